# Decoder: assembled compressed and 32-bit forms, reference decode, sweeps
DECODER_OUT   := $(BUILD_DIR)/unit/decoder
DECODER_CASES := dv/tests/cases/decoder
DECODER_AS    := riscv64-unknown-elf-as -march=rv32imc_zicsr_zifencei -mabi=ilp32
DECODER_AS_FLOAT := riscv64-unknown-elf-as -march=rv32imc_zicsr_zifencei_zfinx -mabi=ilp32
DECODER_COPY  := riscv64-unknown-elf-objcopy
DECODER_SEEDS := 1 2 3

$(DECODER_OUT)/%.o: $(DECODER_CASES)/%.S
	@mkdir -p $(@D)
	$(DECODER_AS) $< -o $@

$(DECODER_OUT)/float32.o: $(DECODER_CASES)/float32.S
	@mkdir -p $(@D)
	$(DECODER_AS_FLOAT) $< -o $@

# One hex value a line, halfwords for the compressed section and words otherwise
$(DECODER_OUT)/rvc.hex: $(DECODER_OUT)/rvc_pairs.o
	$(DECODER_COPY) -O binary -j .rvc $< $(DECODER_OUT)/rvc.bin
	od -An -v -tx2 -w2 $(DECODER_OUT)/rvc.bin > $@

$(DECODER_OUT)/base.hex: $(DECODER_OUT)/rvc_pairs.o
	$(DECODER_COPY) -O binary -j .base $< $(DECODER_OUT)/base.bin
	od -An -v -tx4 -w4 $(DECODER_OUT)/base.bin > $@

$(DECODER_OUT)/base32.hex: $(DECODER_OUT)/base32.o
	$(DECODER_COPY) -O binary -j .text $< $(DECODER_OUT)/base32.bin
	od -An -v -tx4 -w4 $(DECODER_OUT)/base32.bin > $@

$(DECODER_OUT)/float32.hex: $(DECODER_OUT)/float32.o
	$(DECODER_COPY) -O binary -j .text $< $(DECODER_OUT)/float32.bin
	od -An -v -tx4 -w4 $(DECODER_OUT)/float32.bin > $@

DECODER_HEX := $(DECODER_OUT)/rvc.hex $(DECODER_OUT)/base.hex $(DECODER_OUT)/base32.hex \
               $(DECODER_OUT)/float32.hex

.PHONY: test-decoder
test-decoder: $(DECODER_HEX)
	set -e; for seed in $(DECODER_SEEDS); do \
	  $(SIM) -f dv/unit/decoder/files.f --top tb_decoder --seed $$seed \
	    +RVC=$(DECODER_OUT)/rvc.hex +BASE=$(DECODER_OUT)/base.hex \
	    +BASE32=$(DECODER_OUT)/base32.hex +FLOAT32=$(DECODER_OUT)/float32.hex +RANDOM=100000; \
	done

UNIT_TESTS += test-decoder

#!/usr/bin/env bash
# Plant one fault in a copy of the tree, for the float latency proof and its
# simulator form. Runs in the copy and fails if the line is not found.
set -euo pipefail

fault="$1"

plant() {
  local file="$1" line="$2" replacement="$3"
  if ! grep -qF "$line" "$file"; then
    echo "plant_fault: line for $fault not found in $file" >&2
    exit 1
  fi
  LINE="$line" REPLACEMENT="$replacement" perl -0pi -e \
    's/\Q$ENV{LINE}\E/$ENV{REPLACEMENT}/' "$file"
}

case "$fault" in
  # The FPU's WB valid one enabled cycle late
  late_valid)
    plant rtl/fpu/ams_fpu.sv "assign valid_wb_o  = valid_wb_q;" \
      "logic valid_late_q;
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) valid_late_q <= 1'b0;
    else if (en_i) valid_late_q <= valid_wb_q;
  end
  assign valid_wb_o = valid_late_q;"
    ;;
  # fflags takes the flags of every float op in WB, committed or not
  flushed_flags)
    plant rtl/core/ams_wb_commit.sv \
      "if (pipe_retire[pipe] && (wb_i[pipe].dec.cls == CLASS_FPU)) begin" \
      "if (wb_i[pipe].valid && (wb_i[pipe].dec.cls == CLASS_FPU)) begin"
    ;;
  *)
    echo "plant_fault: no fault $fault" >&2
    exit 1
    ;;
esac

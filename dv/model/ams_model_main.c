/* Standalone run of the reference model over a hex image, one line per commit */
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "ams_model.h"

static void usage(const char *name) {
  fprintf(stderr,
          "usage: %s PROGRAM.hex [--boot ADDR] [--hart ID] [--max-steps N] "
          "[--uncorrectable ADDR]... [--flip ADDR:BIT]... [--slot-phase COUNT]\n"
          "       [--slot-mode] [--irq CYCLE:SOURCE:LEVEL]... [--irq-on] [--bus-latency N]\n"
          "       [--bus-mem BASE:LAST] [--bus-slverr BASE:LAST] [--bus-decerr BASE:LAST]\n"
          "       [--bus-off] [--bus-trace] [--bus-write ADDR:WORD]...\n"
          "       [--slave-write CYCLE:ADDR:SOURCE:WORDS[:STRB]]... [--core-reset-block CYCLE]\n"
          "       [--frame-trace] [--quiet]\n",
          name);
}

int main(int argc, char **argv) {
  const char *hex = NULL;
  unsigned boot = 0x80000000u, hart = 0;
  unsigned long max_steps = 2000000;
  int quiet = 0;
  int slot_phase = -1, slot_mode = 0;
  long block = -1;
  unsigned bad[64];
  int bad_count = 0;
  unsigned flip[64][2];
  int flips = 0;
  unsigned irq_cycle[256];
  int irq_source[256], irq_level[256];
  int irq_count = 0, irq_on = 0;
  /* The testbench's responder without options: DECERR everywhere */
  int bus_on = 1, bus_trace = 0, bus_latency = 2;
  int frame_trace = 0;
  unsigned bus_range[3][2] = {{1, 0}, {1, 0}, {1, 0}};
  unsigned bus_poke[64][2];
  int bus_pokes = 0;
  unsigned slave[64][5];
  int slaves = 0;

  for (int i = 1; i < argc; i++) {
    if (!strcmp(argv[i], "--boot") && i + 1 < argc) {
      boot = (unsigned)strtoul(argv[++i], NULL, 0);
    } else if (!strcmp(argv[i], "--hart") && i + 1 < argc) {
      hart = (unsigned)strtoul(argv[++i], NULL, 0);
    } else if (!strcmp(argv[i], "--max-steps") && i + 1 < argc) {
      max_steps = strtoul(argv[++i], NULL, 0);
    } else if (!strcmp(argv[i], "--uncorrectable") && i + 1 < argc && bad_count < 64) {
      bad[bad_count++] = (unsigned)strtoul(argv[++i], NULL, 0);
    } else if (!strcmp(argv[i], "--flip") && i + 1 < argc && flips < 64) {
      if (sscanf(argv[++i], "%x:%u", &flip[flips][0], &flip[flips][1]) != 2) {
        usage(argv[0]);
        return 2;
      }
      flips++;
    } else if (!strcmp(argv[i], "--slot-phase") && i + 1 < argc) {
      slot_phase = (int)(strtoul(argv[++i], NULL, 0) & 15);
    } else if (!strcmp(argv[i], "--slot-mode")) {
      slot_mode = 1;
    } else if (!strcmp(argv[i], "--irq") && i + 1 < argc && irq_count < 256) {
      /* The line changes right after the edge that begins CYCLE, as the
         testbench's +irq does, so the controller sees it from CYCLE + 2 */
      if (sscanf(argv[++i], "%u:%d:%d", &irq_cycle[irq_count], &irq_source[irq_count],
                 &irq_level[irq_count]) != 3) {
        usage(argv[0]);
        return 2;
      }
      irq_count++;
    } else if (!strcmp(argv[i], "--irq-on")) {
      irq_on = 1;
    } else if (!strcmp(argv[i], "--bus-latency") && i + 1 < argc) {
      bus_latency = (int)strtol(argv[++i], NULL, 0);
    } else if ((!strcmp(argv[i], "--bus-mem") || !strcmp(argv[i], "--bus-slverr") ||
                !strcmp(argv[i], "--bus-decerr")) && i + 1 < argc) {
      int which = argv[i][6] == 'm' ? 0 : argv[i][6] == 's' ? 1 : 2;
      if (sscanf(argv[++i], "%x:%x", &bus_range[which][0], &bus_range[which][1]) != 2) {
        usage(argv[0]);
        return 2;
      }
    } else if (!strcmp(argv[i], "--bus-write") && i + 1 < argc && bus_pokes < 64) {
      if (sscanf(argv[++i], "%x:%x", &bus_poke[bus_pokes][0], &bus_poke[bus_pokes][1]) != 2) {
        usage(argv[0]);
        return 2;
      }
      bus_pokes++;
    } else if (!strcmp(argv[i], "--slave-write") && i + 1 < argc && slaves < 64) {
      /* As the testbench's +dma_itcm_write: WORDS 8-byte words copied from
         the image at SOURCE by a burst offered in CYCLE, so the first one is
         pending from CYCLE + 2, with strobes STRB (FF when left out) */
      slave[slaves][4] = 0xFF;
      if (sscanf(argv[++i], "%u:%x:%x:%u:%x", &slave[slaves][0], &slave[slaves][1],
                 &slave[slaves][2], &slave[slaves][3], &slave[slaves][4]) < 4 ||
          !(slave[slaves][4] & 0xFF)) {
        usage(argv[0]);
        return 2;
      }
      slaves++;
    } else if (!strcmp(argv[i], "--core-reset-block") && i + 1 < argc) {
      block = (long)strtoul(argv[++i], NULL, 0);
    } else if (!strcmp(argv[i], "--bus-off")) {
      bus_on = 0;
    } else if (!strcmp(argv[i], "--bus-trace")) {
      bus_trace = 1;
    } else if (!strcmp(argv[i], "--frame-trace")) {
      frame_trace = 1;
    } else if (!strcmp(argv[i], "--quiet")) {
      quiet = 1;
    } else if (argv[i][0] != '-' && !hex) {
      hex = argv[i];
    } else {
      usage(argv[0]);
      return 2;
    }
  }
  if (!hex) {
    usage(argv[0]);
    return 2;
  }
  if (ams_model_init(hex, boot, hart)) return 2;
  for (int i = 0; i < bad_count; i++) ams_model_set_uncorrectable(bad[i], 1);
  for (int i = 0; i < flips; i++) ams_model_tcm_flip(flip[i][0], (int)flip[i][1]);
  if (slot_mode && slot_phase < 0) {
    fprintf(stderr, "%s: --slot-mode needs --slot-phase\n", argv[0]);
    return 2;
  }
  if (slot_phase >= 0) ams_model_set_slot_phase((unsigned)slot_phase, slot_mode);
  if (block >= 0) ams_model_core_reset_block((unsigned)block);
  for (int i = 0; i < slaves; i++) {
    for (unsigned word = 0; word < slave[i][3]; word++) {
      unsigned low, high;
      ams_model_image_word(slave[i][2] + 8 * word, &low);
      ams_model_image_word(slave[i][2] + 8 * word + 4, &high);
      ams_model_slave_write_partial(slave[i][0] + 2, slave[i][1] + 8 * word, low, high,
                                    (int)(slave[i][4] & 0xFF), word > 0);
    }
  }
  if (irq_on) ams_model_irq_present(1);
  for (int i = 0; i < irq_count; i++)
    ams_model_irq_event(irq_cycle[i] + 2, irq_source[i], irq_level[i]);
  if (bus_on) {
    ams_model_set_bus(bus_latency, bus_range[0][0], bus_range[0][1], bus_range[1][0],
                      bus_range[1][1], bus_range[2][0], bus_range[2][1]);
    for (int i = 0; i < bus_pokes; i++) ams_model_bus_write(bus_poke[i][0], bus_poke[i][1]);
  }

  /* Columns: cycle pc instr rd value store-address strobe store-data cause tval flags */
  for (unsigned long step = 0; step < max_steps; step++) {
    unsigned cycle, pc, instr, rd_wdata, mem_addr, mem_wdata, cause, tval;
    int rd_we, rd, mem_we, mem_strb, trap;
    int status = ams_model_step(&cycle, &pc, &instr, &rd_we, &rd, &rd_wdata, &mem_we, &mem_addr,
                                &mem_strb, &mem_wdata, &trap, &cause, &tval);
    if (status < 0) return 2;
    if (status == AMS_MODEL_HALTED) {
      fprintf(stderr, "ams_model: the hart enters debug mode in cycle %u (cause %u, dpc %08x), "
                      "and there is no debug module here to resume it\n", cycle, cause, pc);
      return 3;
    }
    int write, size, prot, strb, resp;
    unsigned addr, wdata, out_cycle, response;
    while (ams_model_bus_next(&write, &addr, &size, &prot, &strb, &wdata, &resp, &out_cycle,
                              &response)) {
      if (bus_trace && !quiet)
        printf("%8u bus %s %08x size %d prot %d strb %x data %08x resp %d response %u\n",
               out_cycle, write ? "write" : "read ", addr, size, prot, strb, wdata, resp, response);
    }
    unsigned frame_low, frame_high, frame_cycle;
    while (ams_model_frame_next(&write, &addr, &frame_low, &frame_high, &frame_cycle)) {
      if (frame_trace && !quiet)
        printf("%8u frame %s %08x %08x %08x\n", frame_cycle, write ? "write" : "read ", addr,
               frame_low, frame_high);
    }
    int unknown, taint, diverge;
    ams_model_last_flags(&unknown, &taint, &diverge);
    if (!quiet) {
      char rd_text[32] = "-- --------", mem_text[40] = "-------- - --------";
      char trap_text[32] = "-- --------", flags[8] = "";
      if (rd_we) snprintf(rd_text, sizeof(rd_text), "x%02d %08x", rd, rd_wdata);
      if (mem_we)
        snprintf(mem_text, sizeof(mem_text), "%08x %x %08x", mem_addr, mem_strb, mem_wdata);
      if (trap) snprintf(trap_text, sizeof(trap_text), "%02x %08x", cause, tval);
      if (unknown) strcat(flags, "U");
      if (taint) strcat(flags, "T");
      if (diverge) strcat(flags, "D");
      if (status == 1) strcat(flags, "E");
      if (!flags[0]) strcat(flags, "-");
      printf("%8u %08x %08x %s %s %s %s\n", cycle, pc, instr, rd_text, mem_text, trap_text, flags);
    }
    if (status == 1) {
      unsigned code = mem_wdata;
      fprintf(stderr, "ams_model: tohost = 0x%x at cycle %u after %lu commits\n", code, cycle,
              step + 1);
      return code == 1 ? 0 : 1;
    }
  }
  fprintf(stderr, "ams_model: no tohost store within %lu commits\n", max_steps);
  return 3;
}

// Operand bypass of one source register in EX
module ams_ex_bypass
  import ams_pkg::*;
  import ams_backend_pkg::*;
(
    input  logic        [REG_AW-1:0] rs_i,
    input  logic        [      31:0] regfile_value_i,
    input  pipe_entry_t [       1:0] mem_i,
    input  pipe_entry_t [       1:0] wb_i,
    input  write_t      [       1:0] last_write_i,
    output logic        [      31:0] value_o
);

  logic [1:0] mem_match;
  logic [1:0] wb_match;

  for (genvar pipe = 0; pipe < 2; pipe++) begin : gen_match
    assign mem_match[pipe] = mem_i[pipe].valid && mem_i[pipe].dec.rd_en &&
        (mem_i[pipe].dec.rd == rs_i);
    assign wb_match[pipe] = wb_i[pipe].valid && wb_i[pipe].dec.rd_en && (wb_i[pipe].dec.rd == rs_i);
  end

  // Youngest producer first. The two pipes of one stage never write the same
  // register, and the scoreboard keeps a result that is not ready yet (load
  // in MEM, multiply or CSR read in WB) from being selected.
  always_comb begin
    if (mem_match[0]) begin
      value_o = mem_i[0].result;
    end else if (mem_match[1]) begin
      value_o = mem_i[1].result;
    end else if (wb_match[0]) begin
      value_o = wb_i[0].result;
    end else if (wb_match[1]) begin
      value_o = wb_i[1].result;
    end else if (last_write_i[0].valid && (last_write_i[0].rd == rs_i)) begin
      value_o = last_write_i[0].data;
    end else if (last_write_i[1].valid && (last_write_i[1].rd == rs_i)) begin
      value_o = last_write_i[1].data;
    end else begin
      value_o = regfile_value_i;
    end
  end

endmodule

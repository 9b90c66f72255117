// PMP unit test with four entries
module tb_pmp_small;

  tb_pmp #(.ENTRIES(4)) u_tb ();

endmodule

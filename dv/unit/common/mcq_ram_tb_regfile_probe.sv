// Bound into every mcq_ram_1r1w_asap7, so the bench sees which path was built
module mcq_ram_tb_regfile_probe;

  initial mcq_ram_tb_pkg::regfile_arrays++;

endmodule

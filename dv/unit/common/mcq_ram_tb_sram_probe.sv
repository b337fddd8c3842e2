// Bound into every mcq_ram_1p_asap7, so the bench sees which path was built
module mcq_ram_tb_sram_probe;

  initial mcq_ram_tb_pkg::sram_arrays++;

endmodule

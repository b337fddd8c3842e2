// Counts of macro tile arrays elaborated in the RAM bench, raised by the probes
package mcq_ram_tb_pkg;

  int unsigned sram_arrays = 0;
  int unsigned regfile_arrays = 0;

endpackage

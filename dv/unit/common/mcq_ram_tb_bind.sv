bind mcq_ram_1p_asap7 mcq_ram_tb_sram_probe u_sram_probe ();
bind mcq_ram_1r1w_asap7 mcq_ram_tb_regfile_probe u_regfile_probe ();

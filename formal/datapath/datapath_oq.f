mcq_pkg.sv
mcq_secded_pkg.sv
mcq_cfg_if.sv
mcq_issue_if.sv
mcq_beat_if.sv
mcq_bp_if.sv
mcq_oq_egress_if.sv
mcq_event_if.sv
mcq_flush_if.sv
mcq_secded_enc.sv
mcq_secded_dec.sv
mcq_fifo.sv
mcq_ram_1p.sv
mcq_ram_1r1w.sv
mcq_crossbar_mux.sv
mcq_crossbar.sv
mcq_output_queue_readout.sv
mcq_output_queue.sv
mcq_datapath_oq_formal.sv

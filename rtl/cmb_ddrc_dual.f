rtl/cmb_pkg.sv
rtl/cmb_reset_sync.sv
rtl/cmb_ram_sp.sv
rtl/cmb_ram_rf.sv
rtl/cmb_addr_map.sv
rtl/cmb_axi_port.sv
rtl/cmb_port_arb.sv
rtl/cmb_bw_cap.sv
rtl/cmb_txn_queue.sv
rtl/cmb_sched_elig.sv
rtl/cmb_sched_turn.sv
rtl/cmb_sched_issue.sv
rtl/cmb_sched.sv
rtl/cmb_timing_spans.sv
rtl/cmb_timing_ready.sv
rtl/cmb_timing_query.sv
rtl/cmb_bank_timing.sv
rtl/cmb_slot_packer.sv
rtl/cmb_refresh_rh.sv
rtl/cmb_ecc_enc.sv
rtl/cmb_ecc_dec.sv
rtl/cmb_ecc_line_enc.sv
rtl/cmb_ecc_line_dec.sv
rtl/cmb_datapath.sv
rtl/cmb_scrub.sv
rtl/cmb_line_fifo.sv
rtl/cmb_first_set.sv
rtl/cmb_sc_mask.sv
rtl/cmb_burst_split.sv
rtl/cmb_axi_port_rd.sv
rtl/cmb_axi_port_wr.sv
rtl/cmb_subchannel.sv
rtl/cmb_init_power.sv
rtl/cmb_regs.sv
rtl/cmb_ddrc.sv

rtl/chk/cmb_axi_port_chk.sv
rtl/chk/cmb_bank_timing_chk.sv
rtl/chk/cmb_datapath_chk.sv
rtl/chk/cmb_ecc_dec_chk.sv
rtl/chk/cmb_ecc_line_dec_chk.sv
rtl/chk/cmb_init_power_chk.sv
rtl/chk/cmb_port_arb_chk.sv
rtl/chk/cmb_bw_cap_chk.sv
rtl/chk/cmb_refresh_rh_chk.sv
rtl/chk/cmb_scrub_chk.sv
rtl/chk/cmb_regs_chk.sv
rtl/chk/cmb_sched_chk.sv
rtl/chk/cmb_slot_packer_chk.sv
rtl/chk/cmb_txn_queue_chk.sv

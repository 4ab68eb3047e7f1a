rtl/atw_ptp.v
rtl/atw_port.v
rtl/atw_servo.v
rtl/atw_trace.v
rtl/atw_fifo.v
rtl/atw_desc_store.v
rtl/atw_ram_1p.v
rtl/atw_ram_2p.v
rtl/atw_count_store.v
rtl/atw_cdc_sync.v
rtl/atw_crc32_16.v
rtl/atw_rr_arb.v
rtl/atw_pick_lowest.v
rtl/atw_interval_step.v
rtl/atw_eng_front.v
rtl/atw_regs.v
rtl/atw_bmca_regs.v
rtl/atw_bmca_cmp.v
rtl/atw_bmca_qual.v
rtl/atw_bmca_rx.v
rtl/atw_bmca_tx.v
rtl/atw_bmca.v
rtl/atw_clk.v
rtl/atw_clk_dom.v
rtl/atw_clk_adj.v
rtl/atw_arith.v
rtl/atw_mon.v
rtl/atw_pdelay.v
rtl/atw_pdelay_txreq.v
rtl/atw_pdelay_init.v
rtl/atw_pdelay_resp.v
rtl/atw_pdelay_seq.v
rtl/atw_pdelay_store.v
rtl/atw_pdelay_calc.v
rtl/atw_pdelay_select.v
rtl/atw_pdelay_mem.v
rtl/atw_pdelay_regs.v
rtl/atw_sync.v
rtl/atw_sync_regs.v
rtl/atw_sync_offset.v
rtl/atw_sync_seq.v
rtl/atw_sync_calc.v
rtl/atw_sync_tx.v
rtl/atw_sync_slave.v
rtl/atw_sync_relay.v
rtl/atw_sync_store.v
rtl/atw_io_gen.v
rtl/atw_io_edge.v
rtl/atw_io.v
rtl/atw_port_rx.v
rtl/atw_rx_parse.v
rtl/atw_tsu.v
rtl/atw_tsu_store.v
rtl/atw_tsu_rx.v
rtl/atw_tsu_tx.v
rtl/atw_tsu_add.v
rtl/atw_port_tx.v
rtl/atw_tx_build.v
rtl/atw_tx_store.v
rtl/atw_tx_stage.v
rtl/atw_edit.v
rtl/atw_edit_calc.v
rtl/atw_edit_rate.v
rtl/atw_edit_regs.v
rtl/atw_servo_dom.v

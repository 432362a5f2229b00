+incdir+rtl
+incdir+rtl/reasm
rtl/tcl_pkg.sv
rtl/inbound/tcl_ib_pkg.sv
rtl/common/tcl_common_pkg.sv
rtl/common/tcl_lzc.sv
rtl/common/tcl_popcount.sv
rtl/common/tcl_sram_macro.sv
rtl/common/tcl_regfile_macro.sv
rtl/common/tcl_ram_sp.sv
rtl/common/tcl_ram_1r1w.sv
rtl/common/tcl_read_buffer.sv
rtl/common/tcl_prefetch_buffer.sv
rtl/common/tcl_fifo.sv
rtl/common/tcl_skid.sv
rtl/common/tcl_realign.sv
rtl/common/tcl_rr_arb.sv
rtl/common/tcl_wrr_arb.sv
rtl/common/tcl_reset_sync.sv
rtl/asap7/tcl_asap7_sram_model.sv
rtl/asap7/tcl_asap7_regfile_model.sv
rtl/asap7/fakeram7_256x256.sv
rtl/asap7/fakeram7_64x256.sv
rtl/asap7/fakeram7_128x64.sv
rtl/asap7/fakeram7_2048x39.sv
rtl/asap7/fakeram7_256x32.sv
rtl/asap7/fakeregfile_128x64.sv
rtl/asap7/fakeregfile_64x64.sv
rtl/asap7/fakeregfile_32x46.sv
rtl/port/tcl_ob_read_cut.sv
rtl/port/tcl_ob_read.sv
rtl/port/tcl_ob_write_pack.sv
rtl/port/tcl_ob_write_seg.sv
rtl/port/tcl_ob_write_read.sv
rtl/port/tcl_ob_write.sv
rtl/port/tcl_tag_free_list.sv
rtl/port/tcl_timer_wheel.sv
rtl/port/tcl_tag_tracker.sv
rtl/port/tcl_admission.sv
rtl/port/tcl_order_queue.sv
rtl/port/tcl_np_queue.sv
rtl/port/tcl_ob_seq.sv
rtl/port/tcl_tx_arb.sv
rtl/port/tcl_fc_manager.sv
rtl/port/tcl_ob_order.sv
rtl/port/tcl_rx_parser.sv
rtl/inbound/tcl_ib_np_lane.sv
rtl/inbound/tcl_ib_engine.sv
rtl/inbound/tcl_ib_completer.sv
rtl/inbound/tcl_dma_master.sv
rtl/port/tcl_err_log.sv
rtl/port/tcl_contain.sv
rtl/reasm/tcl_cpl_align.sv
rtl/reasm/tcl_cell_alloc.sv
rtl/reasm/tcl_cell_buffer.sv
rtl/reasm/tcl_reasm_rmw.sv
rtl/reasm/tcl_reasm_barrier.sv
rtl/reasm/tcl_reasm_ready.sv
rtl/reasm/tcl_reasm_order.sv
rtl/reasm/tcl_r_sequencer.sv
rtl/reasm/tcl_cpl_reasm.sv
rtl/port/tcl_port.sv
rtl/host/tcl_ar_decode.sv
rtl/host/tcl_id_target.sv
rtl/host/tcl_local_responder.sv
rtl/host/tcl_ar_queue.sv
rtl/host/tcl_host_write.sv
rtl/host/tcl_r_merge.sv
rtl/host/tcl_host_frontend.sv
rtl/regs/tcl_regs.sv
rtl/msg/tcl_msg_unit.sv
rtl/p2p/tcl_p2p_regs.sv
rtl/p2p/tcl_p2p_decode.sv
rtl/p2p/tcl_p2p_ingress.sv
rtl/p2p/tcl_p2p_reads.sv
rtl/p2p/tcl_p2p_router.sv
rtl/tcl_rc_top.sv

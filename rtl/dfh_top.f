rtl/dfh_pkg.sv
rtl/common/dfh_ram_1r1w.sv
rtl/common/dfh_ram_1p.sv
rtl/common/dfh_fifo.sv
rtl/common/dfh_clk_gate.sv
rtl/common/dfh_group_gate.sv
rtl/rx/dfh_rx_pkg.sv
rtl/rx/dfh_rx_input.sv
rtl/rx/dfh_rx_parse.sv
rtl/rx/dfh_rx_check.sv
rtl/rx/dfh_rx_store.sv
rtl/rx/dfh_rx_sum.sv
rtl/rx/dfh_rx_drain.sv
rtl/rx/dfh_rx.sv
rtl/lkp/dfh_lkp_pkg.sv
rtl/lkp/dfh_lkp_engine.sv
rtl/lkp/dfh_lkp.sv
rtl/hdr/dfh_hdr_field.sv
rtl/hdr/dfh_hdr_extract.sv
rtl/hdr/dfh_hdr.sv
rtl/seq/dfh_seq_pkg.sv
rtl/seq/dfh_seq_compare.sv
rtl/seq/dfh_seq_view.sv
rtl/seq/dfh_seq_event.sv
rtl/seq/dfh_seq_admit.sv
rtl/seq/dfh_seq_result.sv
rtl/seq/dfh_seq_decide.sv
rtl/seq/dfh_seq_loop.sv
rtl/seq/dfh_seq_output.sv
rtl/seq/dfh_seq_read.sv
rtl/seq/dfh_seq_prep.sv
rtl/seq/dfh_seq_write.sv
rtl/seq/dfh_seq.sv
rtl/gap/dfh_gap_pkg.sv
rtl/gap/dfh_gap_pick.sv
rtl/gap/dfh_gap_queue.sv
rtl/gap/dfh_gap_pool.sv
rtl/gap/dfh_gap_cmd.sv
rtl/gap/dfh_gap_rel_queue.sv
rtl/gap/dfh_gap_rel.sv
rtl/gap/dfh_gap.sv
rtl/buf/dfh_buf_pkg.sv
rtl/buf/dfh_buf_fifo.sv
rtl/buf/dfh_buf_alloc.sv
rtl/buf/dfh_buf_enq.sv
rtl/buf/dfh_buf_deq.sv
rtl/buf/dfh_buf.sv
rtl/rcv/dfh_rcv_pkg.sv
rtl/rcv/dfh_rcv_time.sv
rtl/rcv/dfh_rcv_intake.sv
rtl/rcv/dfh_rcv_wheel_place.sv
rtl/rcv/dfh_rcv_wheel_lists.sv
rtl/rcv/dfh_rcv_wheel_update.sv
rtl/rcv/dfh_rcv_wheel_walk.sv
rtl/rcv/dfh_rcv_wheel.sv
rtl/rcv/dfh_rcv_regs.sv
rtl/rcv/dfh_rcv_build.sv
rtl/rcv/dfh_rcv.sv
rtl/out/dfh_out_pkg.sv
rtl/out/dfh_out_queue.sv
rtl/out/dfh_out_sched.sv
rtl/out/dfh_out_rows.sv
rtl/out/dfh_out_track.sv
rtl/out/dfh_out_stage.sv
rtl/out/dfh_out_relrow.sv
rtl/out/dfh_out_trim.sv
rtl/out/dfh_out_walk.sv
rtl/out/dfh_out_emit.sv
rtl/out/dfh_out.sv
rtl/dma/dfh_dma_pkg.sv
rtl/dma/dfh_dma_queue.sv
rtl/dma/dfh_dma_admit.sv
rtl/dma/dfh_dma_stage.sv
rtl/dma/dfh_dma_axi.sv
rtl/dma/dfh_dma_irq.sv
rtl/dma/dfh_dma_quiesce.sv
rtl/dma/dfh_dma.sv
rtl/csr/dfh_csr_pkg.sv
rtl/csr/dfh_csr_chan_cnt.sv
rtl/csr/dfh_csr_port_cnt.sv
rtl/csr/dfh_csr_rings.sv
rtl/csr/dfh_csr_global.sv
rtl/csr/dfh_csr_bridge.sv
rtl/csr/dfh_csr_engine.sv
rtl/csr/dfh_csr.sv
rtl/pmu/dfh_pmu_pkg.sv
rtl/pmu/dfh_pmu_idle.sv
rtl/pmu/dfh_pmu.sv
rtl/dfh_top.sv

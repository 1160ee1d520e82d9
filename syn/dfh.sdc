# 384 MHz, asap7 units are picoseconds
set clk_period 2604
create_clock -name core_clock -period $clk_period [get_ports i_clk]

# Before placement there are no wires and no clock tree, so 260 ps of setup uncertainty stands in
# for wire delay and skew. Paths between units inside dfh_top get the same margin. A layout, which
# the flow runs with RESULTS_DIR set, times its own wires and clock tree instead.
if {![info exists ::env(RESULTS_DIR)]} {
  set_clock_uncertainty -setup 260 [get_clocks core_clock]
}

# The test mode is a static pin that forces every clock gate open during scan. It never toggles
# in mission mode, so it is held at 0 for timing.
if {[llength [get_ports -quiet i_test_mode]] > 0} {
  set_case_analysis 0 [get_ports i_test_mode]
}

# The neighbours of dfh_top register their side of every port, so 520 ps cover that flop and the
# wire to the block's edge. The two ends of a net between units, or between sub-modules of one
# unit, get delays that add up to the period. Each end gets half of it, unless the logic at one end
# fits in those same 520 ps (a flop with its buffers) or in 780 ps (a few gates before or after a
# flop), which then leaves the rest to the other end. A port behind gates of the top glue gives
# them 130 ps more. The synchronous reset must act in one cycle and is buffered like any other net,
# so it is timed like data, 260 ps after the block's port for the upper levels of its tree.
set flop 520
set gates 780
set half [expr {$clk_period / 2}]
set beyond_flop [expr {$clk_period - $flop}]
set beyond_gates [expr {$clk_period - $gates}]
set glue 130
set flop_glue [expr {$flop + $glue}]
set gates_glue [expr {$gates + $glue}]
set half_glue [expr {$half + $glue}]
set reset [expr {$flop + 260}]

# The sleep decision of dfh_pmu runs straight from the bank counts of dfh_buf, which are flops, back
# into the free lists of dfh_buf, so its net gives dfh_pmu 170 ps more than half the period.
set sleep 170

# The busy line of dfh_dma runs 800 ps from the ring configuration, which dfh_csr holds in flops,
# and dfh_pmu passes its unit busy inputs on to the recent flags in 55 ps. The busy and recent nets
# therefore give dfh_pmu the short end, with 975 ps outside o_busy of dfh_dma and 505 ps outside
# o_unit_recent.
set busy 975
set recent 505

# The takes of dfh_seq leave its decision loop 1,650 ps to 1,740 ps into the cycle, and their
# receivers need 400 ps to 580 ps, which is more than a split of the period leaves the two runs of
# the units alone with their setup uncertainty. Each take net is therefore split so that both ends
# miss by the same amount, and the delay below is the one outside the take output of dfh_seq.
set take_rec 645
set take_cell 706
set take_ctrl 740
set take_ctrl_second 680

# Ports whose delay is not half the period, as module, delay and ports. A delay is the time taken
# outside the port, so it is $flop or $gates where the other end is the short one, and
# $beyond_flop or $beyond_gates where this end is.
set budgets [list \
  dfh_top $flop {*} \
  dfh_rx $flop {\
    i_dec i_ptp_time_ns i_rx_tdata i_rx_tkeep i_rx_tlast i_rx_tuser i_rx_tvalid o_hold_data \
    o_hold_last o_sum o_wake \
  } \
  dfh_rx $flop_glue {i_dec_valid} \
  dfh_rx $reset {i_rst_n} \
  dfh_rx $beyond_gates {\
    i_clk_en o_dlv_data o_dlv_last o_dlv_tag o_dlv_valid o_hold_tag o_hold_valid \
  } \
  dfh_rx $beyond_flop {i_dlv_ready i_hold_ready i_init_done i_sum_ready o_cnt_inc o_sum_valid} \
  dfh_lkp $flop {i_cmd i_cmd_valid i_sum_valid o_sum_ready} \
  dfh_lkp $flop_glue {i_stall} \
  dfh_lkp $reset {i_rst_n} \
  dfh_lkp $beyond_flop {\
    i_sum o_cmd_ready o_entries o_init_done o_reply o_reply_valid o_res o_res_valid \
  } \
  dfh_hdr $flop {\
    i_event i_event_valid i_rcv_event_valid i_res i_res_valid i_tbl_desc i_tbl_index i_tbl_valid \
    i_tbl_wdata i_tbl_word i_tbl_write \
  } \
  dfh_hdr $flop_glue {i_stall} \
  dfh_hdr $reset {i_rst_n} \
  dfh_hdr $gates {o_event_ready o_tbl_ready} \
  dfh_hdr $beyond_flop {i_rcv_event o_init_done o_pkt o_pkt_valid o_tbl_rdata o_tbl_rvalid} \
  dfh_seq $flop {\
    i_cell i_cell_valid i_ctrl i_ctrl_second i_ctrl_second_valid i_ctrl_valid i_freed_total \
    i_pkt i_pkt_valid i_pop_channel i_pop_valid i_rec i_rec_valid i_watermark o_gap_rd_channel \
  } \
  dfh_seq $reset {i_rst_n} \
  dfh_seq $gates {i_pop_count i_rec_tag} \
  dfh_seq $take_rec {o_rec_take} \
  dfh_seq $take_cell {o_cell_take} \
  dfh_seq $take_ctrl {o_ctrl_take} \
  dfh_seq $take_ctrl_second {o_ctrl_second_take} \
  dfh_seq $beyond_flop {\
    i_freed_cells o_cnt o_cnt_valid o_dec o_dec_valid o_dlv o_dlv_valid o_gap_cmd \
    o_gap_cmd_valid o_gap_upd o_gap_upd_valid o_halt_channel o_halt_valid o_hold o_hold_valid \
    o_init_done o_status o_status_valid \
  } \
  dfh_gap $flop {\
    i_cmd i_cmd_valid i_direct_busy i_free i_free_valid i_rel_room o_deq_cell o_deq_discard \
    o_freed_cells \
  } \
  dfh_gap $flop_glue {o_group_clk_en} \
  dfh_gap $reset {i_rst_n} \
  dfh_gap $beyond_gates {i_written o_pop_count o_rec_tag o_rel} \
  dfh_gap [expr {$clk_period - $take_rec}] {i_rec_take} \
  dfh_gap [expr {$clk_period - $take_ctrl}] {i_ctrl_take} \
  dfh_gap [expr {$clk_period - $take_ctrl_second}] {i_ctrl_second_take} \
  dfh_gap $beyond_flop {\
    i_deq_ready i_rd_channel o_ctrl o_ctrl_second o_ctrl_second_valid o_ctrl_valid o_deq_valid \
    o_free_records o_freed_total o_init_done o_pop_channel o_pop_valid o_rec o_rec_valid \
    o_rel_valid o_stall \
  } \
  dfh_buf $flop {\
    i_deq_valid i_hold i_hold_valid o_deq_ready o_port_ready o_rel_cell o_rel_data o_rel_header \
    o_rel_last \
  } \
  dfh_buf $reset {i_rst_n} \
  dfh_buf $gates {i_port_tag i_port_valid o_written} \
  dfh_buf $beyond_gates {i_rel_ready} \
  dfh_buf $beyond_flop {\
    i_deq_cell i_deq_discard i_port_data i_port_last o_bank_cells o_bank_wake_req o_cell \
    o_cell_valid o_free o_free_valid o_init_done o_rel_valid \
  } \
  dfh_buf [expr {$half + $sleep}] {i_bank_sleep} \
  dfh_buf [expr {$clk_period - $take_cell}] {i_cell_take} \
  dfh_rcv $flop {\
    i_long_stop i_now_us i_reg_addr i_reg_valid i_reg_wdata i_reg_write i_req_tready i_upd \
    i_upd_valid o_event o_req_tdata o_req_tdest o_req_tkeep o_req_tlast o_req_tvalid \
  } \
  dfh_rcv $flop_glue {i_step} \
  dfh_rcv $reset {i_rst_n} \
  dfh_rcv $gates {o_reg_ready} \
  dfh_rcv $half_glue {i_event_ready} \
  dfh_rcv $beyond_gates {o_busy} \
  dfh_rcv $beyond_flop {o_event_valid o_init_done o_reg_rdata o_reg_rvalid o_stall} \
  dfh_out $flop {\
    i_class_share i_dlv i_dlv_valid i_out_tready i_rel_valid i_relrow_valid o_out_tdata \
    o_out_tkeep o_out_tlast o_port_ready \
  } \
  dfh_out $flop_glue {o_group_clk_en} \
  dfh_out $reset {i_rst_n} \
  dfh_out $gates {i_port_data i_port_last i_port_tag i_port_valid i_rel o_relrow_ready} \
  dfh_out $half_glue {i_dma_ready} \
  dfh_out $beyond_gates {o_fix_busy o_release_staged} \
  dfh_out $beyond_flop {\
    i_fix_room i_relrow_cell i_relrow_data i_relrow_header i_relrow_last o_direct_busy \
    o_dlv_stall o_dma o_fix o_fix_valid o_quiesced_channel o_quiesced_valid o_rel_room \
  } \
  dfh_dma $flop {\
    i_axi_awready i_axi_bid i_axi_bresp i_axi_bvalid i_axi_wready i_beat i_irq_ack i_ring_cfg \
    o_axi_awaddr o_axi_awburst o_axi_awcache o_axi_awid o_axi_awlen o_axi_awprot o_axi_awsize \
    o_axi_awvalid o_axi_bready o_axi_wdata o_axi_wlast o_axi_wstrb o_axi_wvalid \
  } \
  dfh_dma $reset {i_rst_n} \
  dfh_dma $beyond_flop {o_beat_ready o_ring_status o_write_error} \
  dfh_dma $busy {o_busy} \
  dfh_csr $flop {\
    i_cnt i_cnt_valid i_csr_araddr i_csr_arprot i_csr_arvalid i_csr_awaddr i_csr_awprot \
    i_csr_awvalid i_csr_bready i_csr_rready i_csr_wdata i_csr_wstrb i_csr_wvalid i_dma_error \
    i_fix i_fix_valid i_free_records i_halt_channel i_halt_valid i_lkp_cmd_ready i_lkp_entries \
    i_lkp_reply i_lkp_reply_valid i_pmu_status i_port_cnt_inc i_quiesced_channel \
    i_quiesced_valid i_rcv_reg_rdata i_rcv_reg_rvalid i_ring_status i_status i_status_valid \
    i_tbl_rdata i_tbl_rvalid o_csr_arready o_csr_awready o_csr_bresp o_csr_bvalid o_csr_rdata \
    o_csr_rresp o_csr_rvalid o_csr_wready o_fix_room o_init_done o_irq \
  } \
  dfh_csr $flop_glue {i_units_init_done o_regs_active} \
  dfh_csr $gates {i_fix_busy} \
  dfh_csr $reset {i_rst_n} \
  dfh_csr $beyond_gates {i_event_ready i_rcv_reg_ready i_tbl_ready} \
  dfh_csr $beyond_flop {\
    o_class_share o_event o_event_valid o_lkp_cmd o_lkp_cmd_valid o_pmu_control o_pmu_idle \
    o_rcv_reg_addr o_rcv_reg_valid o_rcv_reg_wdata o_rcv_reg_write o_ring_cfg o_ring_irq_ack \
    o_tbl_desc o_tbl_index o_tbl_valid o_tbl_wdata o_tbl_word o_tbl_write o_watermark \
  } \
  dfh_pmu $flop {i_bank_cells i_bank_wake_req i_control i_idle_cycles} \
  dfh_pmu $flop_glue {o_port_recent} \
  dfh_pmu $reset {i_rst_n} \
  dfh_pmu $gates {o_port_clk_en} \
  dfh_pmu $half_glue {i_unit_req} \
  dfh_pmu $beyond_flop {i_group_clk_en i_port_wake o_status} \
  dfh_pmu [expr {$clk_period - $busy + $glue}] {i_unit_busy} \
  dfh_pmu $recent {o_unit_recent} \
  dfh_pmu [expr {$clk_period - $recent + $glue}] {i_unit_wake} \
  dfh_pmu [expr {$half - $sleep}] {o_bank_sleep} \
  dfh_rx_store $flop {\
    i_chunk i_chunk_valid i_frame_done i_free_ptr i_rewind_row o_wr_data o_wr_en \
  } \
  dfh_rx_store $reset {i_rst_n} \
  dfh_rx_store $half_glue {o_wr_ptr} \
  dfh_rx_store $beyond_gates {i_rewind} \
  dfh_rx_store $beyond_flop {\
    o_first_row_data o_frame_first_row o_frame_wrote o_room_fail o_wr_addr \
  } \
  dfh_rx_sum $flop {i_desc i_first_row_data i_row_data i_window_mask o_sum} \
  dfh_rx_sum $flop_glue {o_row_addr} \
  dfh_rx_sum $reset {i_rst_n} \
  dfh_rx_sum $beyond_gates {i_accept i_row_grant} \
  dfh_rx_sum $beyond_flop {i_sum_ready o_commit_ptr o_row_req o_sum_valid} \
  dfh_csr_chan_cnt $flop {i_read_channel i_read_counter i_read_valid o_read_ready o_read_value} \
  dfh_csr_chan_cnt $gates {i_cnt i_cnt_valid} \
  dfh_csr_chan_cnt $reset {i_rst_n} \
  dfh_csr_chan_cnt $beyond_flop {o_read_done o_walk_done} \
  dfh_out_relrow $flop {\
    i_sel_channel i_sel_count i_sel_end i_sel_held i_sel_marker i_sel_seq i_sel_valid o_cand_end \
  } \
  dfh_out_relrow $reset {i_rst_n} \
  dfh_out_relrow $gates {o_cand_count o_cand_drop o_cand_head_skip o_cand_seq} \
  dfh_out_relrow $gates_glue {i_relrow_valid o_relrow_ready} \
  dfh_out_relrow $half_glue {i_cand_select} \
  dfh_out_relrow $beyond_gates {i_row_take} \
  dfh_out_relrow $beyond_flop {\
    i_relrow_cell i_relrow_data i_relrow_header i_relrow_last o_mark_end o_mark_from o_row_data \
    o_row_last o_row_valid \
  } \
  dfh_dma_admit $flop {i_beat i_ring_cfg i_ring_gen i_stage_free o_row_data} \
  dfh_dma_admit $flop_glue {i_ring_active i_ring_restart} \
  dfh_dma_admit $reset {i_rst_n} \
  dfh_dma_admit $half_glue {o_busy} \
  dfh_dma_admit $beyond_flop {o_beat_ready o_dropped o_row_meta o_row_valid} \
  dfh_buf_alloc $flop {i_free_cell i_free_valid} \
  dfh_buf_alloc [expr {$clk_period - $take_cell}] {i_cell_take} \
  dfh_buf_alloc $reset {i_rst_n} \
  dfh_buf_alloc $half_glue {o_busy} \
  dfh_buf_alloc $beyond_flop {\
    i_spare_take o_bank_cells o_bank_wake_req o_cell o_cell_valid o_init_done o_spare_cell \
    o_spare_valid \
  } \
  dfh_rcv_wheel_update $flop {\
    i_armed i_now_us i_rec_restart i_rec_valid i_rec_want i_valid i_walk_expiring i_walk_record \
    i_wheel \
    o_timer_rd_addr o_timer_rd_en \
  } \
  dfh_rcv_wheel_update $flop_glue {i_step} \
  dfh_rcv_wheel_update $reset {i_rst_n} \
  dfh_rcv_wheel_update $gates {i_entry i_row_wr_addr i_row_wr_en i_timer_rd_data} \
  dfh_rcv_wheel_update $beyond_flop {\
    i_op_insert i_op_record i_op_valid o_busy o_list_insert o_open o_record \
  } \
  dfh_seq_loop $flop {\
    i_cell i_cell_valid i_ctrl i_ctrl_second i_ctrl_second_valid i_ctrl_valid i_line i_pkt \
    i_pop_channel i_pop_valid i_rec i_rec_valid i_valid o_line_update o_next_held \
  } \
  dfh_seq_loop $reset {i_rst_n} \
  dfh_seq_loop $gates {i_base i_rec_tag} \
  dfh_seq_loop $take_rec {o_rec_take} \
  dfh_seq_loop $take_cell {o_cell_take} \
  dfh_seq_loop $take_ctrl {o_ctrl_take} \
  dfh_seq_loop $take_ctrl_second {o_ctrl_second_take} \
  dfh_seq_loop $beyond_flop {\
    o_decided_channel o_decided_core o_decided_hit o_decided_valid o_line o_pkt o_prep o_valid \
    o_view \
  } \
  dfh_gap_cmd $flop {\
    i_cmd i_cmd_valid i_init_channel i_init_done o_content o_ctrl_content_index o_link_wr_data \
    o_link_wr_node o_rec_content_index o_rec_free_index o_wake_anchor o_wake_appends o_wake_link \
    o_wake_pops \
  } \
  dfh_gap_cmd $flop_glue {\
    i_init_wr i_node i_node_valid o_ctrl_content_wr o_dest_wr o_link_wr o_rec_content_wr \
  } \
  dfh_gap_cmd $reset {i_rst_n} \
  dfh_gap_cmd $gates {o_group_clk_en o_rec_free o_wake} \
  dfh_gap_cmd $gates_glue {o_node_take} \
  dfh_gap_cmd $half_glue {o_busy} \
  dfh_gap_cmd $beyond_flop {o_class o_cmd_groups o_dest o_dest_channel o_discard_appends o_stall} \
]

# Every delay is counted from the clock at one of the design's own flops, because the ports face
# flops on the same clock tree. Counted from the clock port instead, each input flop would need the
# whole insertion delay of the tree in hold buffers.
set reference [lindex [all_registers -edge_triggered -clock_pins] 0]

# about 25 um of route at 0.17 fF/um and the input of a buffer, in fF
set_load 5 [all_outputs]

set design [current_design]
set groups [dict create]
foreach port [concat [all_inputs] [all_outputs]] {
  set name [get_full_name $port]
  regsub {\[.*} $name {} name
  if {$name eq "i_clk"} {
    continue
  }
  set delay $half
  foreach {module value patterns} $budgets {
    if {$module eq $design} {
      foreach pattern $patterns {
        if {[string match $pattern $name]} {
          set delay $value
        }
      }
    }
  }
  dict lappend groups [list [get_property $port direction] $delay] $port
}
dict for {key group} $groups {
  lassign $key direction delay
  if {$direction eq "input"} {
    set_input_delay -max $delay -clock core_clock -reference_pin $reference $group
    set_input_delay -min 52 -clock core_clock -reference_pin $reference $group
  } else {
    set_output_delay -max $delay -clock core_clock -reference_pin $reference $group
    set_output_delay -min -52 -clock core_clock -reference_pin $reference $group
  }
}

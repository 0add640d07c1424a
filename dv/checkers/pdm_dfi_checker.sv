// =============================================================================
// pdm_dfi_checker.sv : command issue and data path assertions
// =============================================================================

module pdm_dfi_checker (
    input logic          clk,
    input logic          rst_n,
    input logic          fsw_tim_load,
    input logic [   7:0] cfg_wl,
    input logic          seq_cmd_valid,
    input logic [   3:0] seq_cmd,
    input logic          seq_cmd_rank,
    input logic          ref_cmd_valid,
    input logic          ref_cmd_urgent,
    input logic          sched_cmd_valid,
    input logic          dfi_ref_accept,
    input logic          dfi_sched_accept,
    input logic          dfi_acc_valid,
    input logic [   3:0] dfi_acc_cmd,
    input logic          dfi_acc_rank,
    input logic          phy_cmd_valid,
    input logic [   3:0] phy_cmd,
    input logic          phy_wr_valid,
    input logic          phy_rd_valid,
    input logic          phy_mrr_valid,
    input logic          track_empty,
    input logic [   4:0] mrr_pending,
    input logic          ram_wr_en,
    input logic [   6:0] ram_wr_addr,
    input logic          ram_rd_en,
    input logic [   6:0] ram_rd_addr,
    input logic          burst_start,
    input logic          burst_active,
    input logic          wdata_busy,
    input logic          sched_adm_ecc,
    input logic [   3:0] sched_cmd,
    input logic [   2:0] sched_cmd_kind,
    input logic          dfi_idle,
    input logic          arb_beat_valid,
    input logic [   1:0] arb_beat_index,
    input logic          chk_adm_valid,
    input logic [   4:0] chk_adm_entry,
    input logic [   1:0] chk_adm_beat,
    input logic          chk_wr_valid,
    input logic [   4:0] sched_cmd_entry,
    input logic          rd_fill,
    input logic [ 127:0] phy_rd_data,
    input logic          dfi_fill_valid,
    input logic [ 127:0] dfi_fill_data,
    input logic          ret_port_valid,
    input logic          ret_merge_valid,
    input logic          dec_port_valid,
    input logic          dec_merge_valid,
    input logic          merge_ret_valid,
    input logic [   2:0] merge_ret_line,
    input logic          ecc_copy_valid,
    input logic [   2:0] ecc_copy_merge,
    input logic [   1:0] ecc_copy_beat,
    input logic [ 127:0] ecc_copy_data,
    input logic [   1:0] ecc_copy_sector_valid,
    input logic [4095:0] merge_data,
    input logic [  63:0] merge_sv,
    input logic          rmw_valid_s2,
    input logic [   4:0] rmw_entry_s2,
    input logic [   1:0] rmw_beat_s2,
    input logic          dfi_rd_acc_valid,
    input logic          dfi_wr_acc_valid,
    input logic          scrub_merge_valid,
    input logic          dfi_merge_fixed,
    input logic          sched_scrub_done,
    input logic          sched_scrub_fixed,
    input logic          dfi_scrub_done_valid,
    input logic          drift_cmd_valid,
    input logic          dfi_drift_accept,
    input logic          sched_held,
    input logic [   1:0] lane_wr_hold,
    input logic [   3:0] dfi_acc_mrf,
    input logic          phy_cmd_rank,
    input logic [   3:0] phy_cmd_mrf,
    input logic          drift_upd_req,
    input logic          drift_upd_rank,
    input logic          dfi_upd_done,
    input logic          cfg_drift_en,
    input logic [   1:0] drift_measured,
    input logic          drift_limit,
    input logic          chan_peer_limit,
    input logic          cfg_dq_stale,
    input logic          dqt_lane_valid,
    input logic          fsw_dqt_rank,
    input logic [  23:0] phy_lane_wr_delay,
    input logic          rd_train,
    input logic          rd_routed,
    input logic          dec_valid,
    input logic          dfi_train_rd_valid,
    input logic [ 127:0] dfi_train_rd_data
);

  // Armed from the first reset
  logic armed;

  pdm_check_arm u_check_arm (
      .clk  (clk),
      .rst_n(rst_n),
      .armed(armed)
  );

  // The shared include declares every project constant, most unused here.
  /* verilator lint_off UNUSEDPARAM */
  `include "pdm_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  // ===========================================================================
  // Source select
  // ===========================================================================
  a_one_source :
  assert property (@(posedge clk) disable iff (!armed) $onehot0(
      {dfi_ref_accept, dfi_sched_accept, dfi_drift_accept}
  ));

  a_seq_always_taken :
  assert property (@(posedge clk) disable iff (!armed)
      seq_cmd_valid |-> dfi_acc_valid && !dfi_ref_accept && !dfi_sched_accept && !dfi_drift_accept &&
      (dfi_acc_cmd == seq_cmd) && (dfi_acc_rank == seq_cmd_rank));

  a_urgent_before_sched :
  assert property (@(posedge clk) disable iff (!armed)
      !seq_cmd_valid && ref_cmd_valid && ref_cmd_urgent |-> dfi_ref_accept);

  a_sched_before_ref :
  assert property (@(posedge clk) disable iff (!armed)
      !seq_cmd_valid && sched_cmd_valid && !sched_held && !(ref_cmd_valid && ref_cmd_urgent) &&
      !drift_cmd_valid |-> dfi_sched_accept);

  // A held WR gives the cycle away and is never accepted
  a_held_wr_gives_way :
  assert property (@(posedge clk) disable iff (!armed)
      !seq_cmd_valid && ref_cmd_valid && sched_held && !drift_cmd_valid |-> dfi_ref_accept);

  a_held_wr_refused :
  assert property (@(posedge clk) disable iff (!armed) sched_held |-> !dfi_sched_accept);

  // The tracker goes after the sequencer and urgent refresh only
  a_drift_order :
  assert property (@(posedge clk) disable iff (!armed)
      dfi_drift_accept |-> drift_cmd_valid && !seq_cmd_valid && !(ref_cmd_valid && ref_cmd_urgent));

  a_drift_before_sched :
  assert property (@(posedge clk) disable iff (!armed)
      drift_cmd_valid && !seq_cmd_valid && !(ref_cmd_valid && ref_cmd_urgent) |->
      dfi_drift_accept);

  a_idle_ref_taken :
  assert property (@(posedge clk) disable iff (!armed)
      !seq_cmd_valid && !sched_cmd_valid && !drift_cmd_valid && ref_cmd_valid |-> dfi_ref_accept);

  a_accept_has_valid :
  assert property (@(posedge clk) disable iff (!armed)
      (dfi_ref_accept |-> ref_cmd_valid) and (dfi_sched_accept |-> sched_cmd_valid));

  a_acc_valid_exact :
  assert property (@(posedge clk) disable iff (!armed)
      dfi_acc_valid == (seq_cmd_valid || dfi_ref_accept || dfi_sched_accept || dfi_drift_accept));

  a_phy_cmd_registered :
  assert property (@(posedge clk) disable iff (!armed) phy_cmd_valid == $past(
      dfi_acc_valid
  ) && (!phy_cmd_valid || phy_cmd == $past(
      dfi_acc_cmd
  )));

  // ===========================================================================
  // Write data window
  // ===========================================================================
  // Bit i of the window map is the expected phy_wr_valid i cycles from now.
  localparam int MAP_W = 264;

  logic [      7:0] wl_q;
  logic [MAP_W-1:0] window_q;
  logic [MAP_W-1:0] window_next;
  logic [MAP_W-1:0] window_new;
  logic             phy_wr_cmd;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wl_q <= 8'd2;
    end else if (fsw_tim_load) begin
      wl_q <= (cfg_wl < 8'd2) ? 8'd2 : cfg_wl;
    end
  end

  assign phy_wr_cmd  = phy_cmd_valid && ((phy_cmd == PDM_CMD_WR) ||
                                        ((phy_cmd == PDM_CMD_MPC) && (phy_cmd_mrf == PDM_MPC_WR_FIFO)));
  assign window_next = window_q >> 1;
  assign window_new = phy_wr_cmd ? ({{(MAP_W - 4) {1'b0}}, 4'hF} << (int'(wl_q) - 1)) : '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      window_q <= '0;
    end else begin
      window_q <= window_next | window_new;
    end
  end

  a_wr_beats_at_wl :
  assert property (@(posedge clk) disable iff (!armed) phy_wr_valid == window_q[0]);

  a_wr_windows_apart :
  assert property (@(posedge clk) disable iff (!armed) (window_next & window_new) == '0);

  a_wr_burst_apart :
  assert property (@(posedge clk) disable iff (!armed) burst_start |-> !burst_active);

  a_load_when_quiet :
  assert property (@(posedge clk) disable iff (!armed) fsw_tim_load |-> !wdata_busy);

  // ===========================================================================
  // Data RAM slots
  // ===========================================================================
  logic [127:0] slot_written_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_written_q <= '0;
    end else begin
      if (ram_rd_en) begin
        slot_written_q[ram_rd_addr] <= 1'b0;
      end
      if (ram_wr_en) begin
        slot_written_q[ram_wr_addr] <= 1'b1;
      end
    end
  end

  a_slot_written_before_read :
  assert property (@(posedge clk) disable iff (!armed) ram_rd_en |-> slot_written_q[ram_rd_addr]);

  // ===========================================================================
  // Read return
  // ===========================================================================
  a_read_data_tracked :
  assert property (@(posedge clk) disable iff (!armed) phy_rd_valid |-> !track_empty);

  a_mrr_response_tracked :
  assert property (@(posedge clk) disable iff (!armed) phy_mrr_valid |-> (mrr_pending != '0));

  // Plain and decoded returns share the outputs, so they must never meet.
  a_return_paths_apart :
  assert property (@(posedge clk) disable iff (!armed)
      !(ret_port_valid && dec_port_valid) && !(ret_merge_valid && dec_merge_valid));

  // ===========================================================================
  // Fill beats
  // ===========================================================================
  a_fill_beat_kept :
  assert property (@(posedge clk) disable iff (!armed) (dfi_fill_valid == $past(
      rd_fill
  )) && (!dfi_fill_valid || (dfi_fill_data == $past(
      phy_rd_data
  ))));

  // Every accepted fill RD owes four fill beats, and the unit may not go idle
  // while one is owed.
  logic [7:0] fill_owed_q;
  logic       fill_rd_accept;

  assign fill_rd_accept = dfi_sched_accept && (sched_cmd == PDM_CMD_RD) &&
      (sched_cmd_kind == PDM_KIND_ECC_FILL);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fill_owed_q <= '0;
    end else begin
      fill_owed_q <= fill_owed_q + (fill_rd_accept ? 8'd4 : 8'd0) - (dfi_fill_valid ? 8'd1 : 8'd0);
    end
  end

  a_fill_beat_owed :
  assert property (@(posedge clk) disable iff (!armed) dfi_fill_valid |-> (fill_owed_q != '0));

  a_fill_beats_before_idle :
  assert property (@(posedge clk) disable iff (!armed) dfi_idle |-> (fill_owed_q == '0));

  // ===========================================================================
  // Copy beats
  // ===========================================================================
  logic         copy_seen_q;
  logic [  4:0] copy_slot_q;
  logic [127:0] copy_data_q;
  logic [  1:0] copy_sv_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      copy_seen_q <= 1'b0;
      copy_slot_q <= '0;
      copy_data_q <= '0;
      copy_sv_q   <= '0;
    end else begin
      copy_seen_q <= ecc_copy_valid;
      copy_slot_q <= {ecc_copy_merge, ecc_copy_beat};
      copy_data_q <= ecc_copy_data;
      copy_sv_q   <= ecc_copy_sector_valid;
    end
  end

  a_copy_beat_kept :
  assert property (@(posedge clk) disable iff (!armed)
      copy_seen_q |-> (merge_data[copy_slot_q*128+:128] == copy_data_q) &&
      (merge_sv[copy_slot_q*2+:2] == copy_sv_q));

  a_copy_apart_from_return :
  assert property (@(posedge clk) disable iff (!armed)
      !(ecc_copy_valid && merge_ret_valid && (ecc_copy_merge == merge_ret_line)));

  // ===========================================================================
  // Check-byte store
  // ===========================================================================
  // Bit b of an entry's mask is set once beat b of its ECC line is encoded.
  logic [127:0] check_beats_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      check_beats_q <= '0;
    end else begin
      if (arb_beat_valid && (arb_beat_index == 2'd0)) begin
        check_beats_q[chk_adm_entry*4+:4] <= '0;
      end
      if (dfi_rd_acc_valid && sched_cmd_kind == PDM_KIND_SCRUB) begin
        check_beats_q[sched_cmd_entry*4+:4] <= '0;
      end
      if (chk_adm_valid) begin
        check_beats_q[{chk_adm_entry, chk_adm_beat}] <= 1'b1;
      end
      // A scrub's check bytes come from its merge alone
      if (rmw_valid_s2) begin
        check_beats_q[{rmw_entry_s2, rmw_beat_s2}] <= 1'b1;
      end
    end
  end

  a_check_before_wr :
  assert property (@(posedge clk) disable iff (!armed)
      chk_wr_valid |-> (check_beats_q[sched_cmd_entry*4+:4] == 4'hF));

  a_check_with_ecc_admission :
  assert property (@(posedge clk) disable iff (!armed)
      arb_beat_valid && (arb_beat_index == 2'd0) |-> (chk_adm_valid == sched_adm_ecc));

  // ===========================================================================
  // Scrubs
  // ===========================================================================
  logic scrub_busy_q;
  logic scrub_wr;
  logic scrub_rd;
  logic scrub_wr_acc;

  assign scrub_rd     = dfi_rd_acc_valid && sched_cmd_kind == PDM_KIND_SCRUB;
  assign scrub_wr_acc = dfi_wr_acc_valid && sched_cmd_kind == PDM_KIND_SCRUB;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      scrub_busy_q <= 1'b0;
    end else if (scrub_rd) begin
      scrub_busy_q <= 1'b1;
    end else if (dfi_scrub_done_valid) begin
      scrub_busy_q <= 1'b0;
    end
  end

  // A scrub may write only after a merge report with a corrected word
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      scrub_wr <= 1'b0;
    end else if (scrub_merge_valid) begin
      scrub_wr <= dfi_merge_fixed;
    end else if (dfi_scrub_done_valid) begin
      scrub_wr <= 1'b0;
    end
  end

  a_scrub_free_in_flight :
  assert property (@(posedge clk) disable iff (!armed)
      sched_scrub_done |-> scrub_busy_q && (sched_scrub_fixed == scrub_wr));

  a_scrub_one_in_flight :
  assert property (@(posedge clk) disable iff (!armed) scrub_rd |-> !scrub_busy_q);

  a_scrub_wr_fixed :
  assert property (@(posedge clk) disable iff (!armed) scrub_wr_acc |-> scrub_wr);

  a_scrub_done_once :
  assert property (@(posedge clk) disable iff (!armed)
      dfi_scrub_done_valid |-> scrub_busy_q && !scrub_rd);

  // ===========================================================================
  // Update window and write holds
  // ===========================================================================
  logic acc_burst;

  assign acc_burst = dfi_acc_valid && ((dfi_acc_cmd == PDM_CMD_WR) ||
                                       ((dfi_acc_cmd == PDM_CMD_MPC) &&
                                        (dfi_acc_mrf == PDM_MPC_WR_FIFO)));

  // No WR or WR_FIFO to a rank from its update request to the cycle after its
  // done pulse, which covers the cycle in which the delay changes.
  a_no_wr_in_window :
  assert property (@(posedge clk) disable iff (!armed)
      acc_burst |-> !(drift_upd_req && (drift_upd_rank == dfi_acc_rank)));

  a_no_wr_held :
  assert property (@(posedge clk) disable iff (!armed)
      acc_burst && (dfi_acc_cmd == PDM_CMD_WR) |-> !lane_wr_hold[dfi_acc_rank]);

  a_done_in_window :
  assert property (@(posedge clk) disable iff (!armed) dfi_upd_done |-> drift_upd_req);

  a_done_once :
  assert property (@(posedge clk) disable iff (!armed) dfi_upd_done |=> !dfi_upd_done);

  // Hold sources
  // A WR accepted in the cycle before an update request has its last beat on
  // the PHY WL + 4 cycles after its accept, WL + 3 after the request. The delay
  // changes in the next cycle and the done pulse, the last cycle of the hold,
  // follows, so a window holds its rank for at most WL + 6 cycles.
  localparam int UPD_TAIL = 4;
  localparam int UPD_HOLD_EXTRA = (UPD_TAIL - 1) + 3;

  logic [1:0]      upd_hold;
  logic [1:0]      meas_hold;
  logic            stale_hold;
  logic [1:0][8:0] upd_cycles;
  logic            meas_armed_q;
  logic            stale_q;
  logic            stale_seen_q;

  always_comb begin
    for (int r = 0; r < 2; r++) begin
      upd_hold[r]  = drift_upd_req && (drift_upd_rank == r[0]);
      meas_hold[r] = meas_armed_q && cfg_drift_en && !drift_measured[r];
    end
  end
  assign stale_hold = drift_limit || chan_peer_limit || stale_q;

  // A drift limit holds until a timing load, or until software clears the
  // STALE bit that the limit set. The scheduler checker's starvation count
  // takes stale_hold as its exemption.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      upd_cycles   <= '0;
      meas_armed_q <= 1'b0;
      stale_q      <= 1'b0;
      stale_seen_q <= 1'b0;
    end else begin
      for (int r = 0; r < 2; r++) begin
        if (!upd_hold[r]) upd_cycles[r] <= '0;
        else if (upd_cycles[r] != '1) upd_cycles[r] <= upd_cycles[r] + 9'd1;
      end
      if (fsw_tim_load) meas_armed_q <= cfg_drift_en;
      if (fsw_tim_load) begin
        stale_q      <= 1'b0;
        stale_seen_q <= 1'b0;
      end else if (drift_limit || chan_peer_limit) begin
        stale_q <= 1'b1;
      end else if (stale_q && stale_seen_q && !cfg_dq_stale) begin
        stale_q      <= 1'b0;
        stale_seen_q <= 1'b0;
      end else if (stale_q && cfg_dq_stale) begin
        stale_seen_q <= 1'b1;
      end
    end
  end

  generate
    for (genvar r = 0; r < 2; r++) begin : g_hold
      a_upd_hold_length :
      assert property (@(posedge clk) disable iff (!armed)
          upd_hold[r] |-> (32'(upd_cycles[r]) < 32'(wl_q) + UPD_HOLD_EXTRA));

      a_hold_named_source :
      assert property (@(posedge clk) disable iff (!armed)
          lane_wr_hold[r] |-> upd_hold[r] || meas_hold[r] || stale_hold);

      a_hold_kept :
      assert property (@(posedge clk) disable iff (!armed)
          upd_hold[r] || meas_hold[r] || stale_hold |-> lane_wr_hold[r]);
    end
  endgenerate

  // Beats of each rank on the PHY, as the window map above
  logic [1:0][MAP_W-1:0] rank_window_q;
  logic [1:0]            rank_beat_q1;
  logic [1:0]            rank_train_q1;
  logic [1:0]            rank_train_q2;
  logic                  load_q1;
  logic [1:0][     11:0] wr_delay_q1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rank_window_q <= '0;
      rank_beat_q1  <= '0;
      rank_train_q1 <= '0;
      rank_train_q2 <= '0;
      load_q1       <= 1'b0;
      wr_delay_q1   <= '0;
    end else begin
      for (int r = 0; r < 2; r++) begin
        rank_window_q[r] <= (rank_window_q[r] >> 1) | ((phy_cmd_rank == r[0]) ? window_new : '0);
        rank_beat_q1[r]  <= rank_window_q[r][0];
        rank_train_q1[r] <= dqt_lane_valid && (fsw_dqt_rank == r[0]);
      end
      rank_train_q2 <= rank_train_q1;
      load_q1       <= fsw_tim_load;
      wr_delay_q1   <= phy_lane_wr_delay;
    end
  end

  generate
    for (genvar r = 0; r < 2; r++) begin : g_wr_delay
      logic delay_moved;
      logic loaded_or_trained;

      assign delay_moved = phy_lane_wr_delay[12*r+:12] != wr_delay_q1[r];
      assign loaded_or_trained = load_q1 || rank_train_q1[r] || rank_train_q2[r];

      // The write delay moves only at a load, under training or at the done
      // pulse of the rank's update window
      a_wr_delay_moves :
      assert property (@(posedge clk) disable iff (!armed)
          delay_moved |-> loaded_or_trained || (dfi_upd_done && (drift_upd_rank == r[0])));

      // and in a window only with none of the rank's beats on the PHY or due
      a_wr_delay_quiet :
      assert property (@(posedge clk) disable iff (!armed)
          delay_moved && !loaded_or_trained |-> (rank_window_q[r] == '0) && !rank_beat_q1[r]);
    end
  endgenerate

  // ===========================================================================
  // Trainer reads
  // ===========================================================================
  // A trainer beat takes no other route, is not decoded and leaves on its own
  // output a cycle later with the PHY data.
  a_train_beat_alone :
  assert property (@(posedge clk) disable iff (!armed) rd_train |-> !rd_routed && !dec_valid);

  a_train_beat_out :
  assert property (@(posedge clk) disable iff (!armed) (dfi_train_rd_valid == $past(
      rd_train
  )) && (!dfi_train_rd_valid || (dfi_train_rd_data == $past(
      phy_rd_data
  ))));

  // ===========================================================================
  // Cover points
  // ===========================================================================
  // The error report is read from the bound datapath.
  c_uncorrectable_word :
  cover property (@(posedge clk) disable iff (!armed)
      pdm_dfi.dfi_ue_valid && !pdm_dfi.dfi_ue_scrub);

  c_scrub_uncorrectable_word :
  cover property (@(posedge clk) disable iff (!armed) pdm_dfi.dfi_ue_valid && pdm_dfi.dfi_ue_scrub);

endmodule

bind pdm_dfi pdm_dfi_checker u_pdm_dfi_checker (
    .clk(clk),
    .rst_n(rst_n),
    .fsw_tim_load(fsw_tim_load),
    .cfg_wl(cfg_wl),
    .seq_cmd_valid(seq_cmd_valid),
    .seq_cmd(seq_cmd),
    .seq_cmd_rank(seq_cmd_rank),
    .ref_cmd_valid(ref_cmd_valid),
    .ref_cmd_urgent(ref_cmd_urgent),
    .sched_cmd_valid(sched_cmd_valid),
    .dfi_ref_accept(dfi_ref_accept),
    .dfi_sched_accept(dfi_sched_accept),
    .dfi_acc_valid(dfi_acc_valid),
    .dfi_acc_cmd(dfi_acc_cmd),
    .dfi_acc_rank(dfi_acc_rank),
    .phy_cmd_valid(phy_cmd_valid),
    .phy_cmd(phy_cmd),
    .phy_wr_valid(phy_wr_valid),
    .phy_rd_valid(phy_rd_valid),
    .phy_mrr_valid(phy_mrr_valid),
    .track_empty(u_rdret.track_empty),
    .mrr_pending(u_rdret.mrr_pending_q),
    .ram_wr_en(u_wdata.arb_beat_valid),
    .ram_wr_addr(u_wdata.ram_wr_slot),
    .ram_rd_en(u_wdata.read_ram),
    .ram_rd_addr(u_wdata.read_slot),
    .burst_start(u_wdata.burst_start),
    .burst_active(u_wdata.burst_active_q),
    .wdata_busy(u_wdata.dfi_wdata_busy),
    .sched_adm_ecc(sched_adm_ecc),
    .sched_cmd(sched_cmd),
    .sched_cmd_kind(sched_cmd_kind),
    .dfi_idle(dfi_idle),
    .arb_beat_valid(arb_beat_valid),
    .arb_beat_index(arb_beat_index),
    .chk_adm_valid(u_check.chk_adm_valid),
    .chk_adm_entry(u_check.chk_adm_entry),
    .chk_adm_beat(u_check.chk_adm_beat),
    .chk_wr_valid(chk_wr_valid),
    .sched_cmd_entry(sched_cmd_entry),
    .rd_fill(u_rdret.rd_fill),
    .phy_rd_data(phy_rd_data),
    .dfi_fill_valid(dfi_fill_valid),
    .dfi_fill_data(dfi_fill_data),
    .ret_port_valid(u_rdret.ret_port_valid_q),
    .ret_merge_valid(u_rdret.ret_merge_valid_q),
    .dec_port_valid(u_rdret.dec_port_s2),
    .dec_merge_valid(u_rdret.merge_dec_valid),
    .merge_ret_valid(u_merge.merge_ret_valid),
    .merge_ret_line(u_merge.merge_ret_line),
    .ecc_copy_valid(ecc_copy_valid),
    .ecc_copy_merge(ecc_copy_merge),
    .ecc_copy_beat(ecc_copy_beat),
    .ecc_copy_data(ecc_copy_data),
    .ecc_copy_sector_valid(ecc_copy_sector_valid),
    .merge_data(u_merge.merge_data_q),
    .merge_sv(u_merge.merge_sv_q),
    .rmw_valid_s2(u_check.rmw_valid_s2),
    .rmw_entry_s2(u_check.rmw_entry_s2),
    .rmw_beat_s2(u_check.rmw_beat_s2),
    .dfi_rd_acc_valid(dfi_rd_acc_valid),
    .dfi_wr_acc_valid(dfi_wr_acc_valid),
    .scrub_merge_valid(dfi_merge_valid && dfi_merge_scrub),
    .dfi_merge_fixed(dfi_merge_fixed),
    .sched_scrub_done(sched_scrub_done),
    .sched_scrub_fixed(sched_scrub_fixed),
    .dfi_scrub_done_valid(dfi_scrub_done_valid),
    .drift_cmd_valid(drift_cmd_valid),
    .dfi_drift_accept(dfi_drift_accept),
    .sched_held(dfi_sched_held),
    .lane_wr_hold(lane_wr_hold),
    .dfi_acc_mrf(dfi_acc_mrf),
    .phy_cmd_rank(phy_cmd_rank),
    .phy_cmd_mrf(phy_cmd_mrf),
    .drift_upd_req(drift_upd_req),
    .drift_upd_rank(drift_upd_rank),
    .dfi_upd_done(dfi_upd_done),
    .cfg_drift_en(cfg_drift_en),
    .drift_measured(drift_measured),
    .drift_limit(drift_limit),
    .chan_peer_limit(chan_peer_limit),
    .cfg_dq_stale(cfg_dq_stale),
    .dqt_lane_valid(dqt_lane_valid),
    .fsw_dqt_rank(fsw_dqt_rank),
    .phy_lane_wr_delay(phy_lane_wr_delay),
    .rd_train(u_rdret.rd_train),
    .rd_routed            (u_rdret.rd_plain_port || u_rdret.rd_plain_merge || u_rdret.rd_fill ||
                           u_rdret.rd_dec_port || u_rdret.rd_dec_merge || u_rdret.rd_wb),
    .dec_valid(u_rdret.u_dec.dec_valid),
    .dfi_train_rd_valid(dfi_train_rd_valid),
    .dfi_train_rd_data(dfi_train_rd_data)
);

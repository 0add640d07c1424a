// =============================================================================
// pdm_sched_unit_top.sv : scheduler and timing engine unit testbench top
// =============================================================================

module pdm_sched_unit_top (
    input  logic         clk,
    input  logic         rst_n,
    input  logic [  5:0] cfg_wr_high,
    input  logic [  5:0] cfg_wr_low,
    input  logic [ 15:0] cfg_starve,
    input  logic [  3:0] cfg_high_qos,
    input  logic         fsw_traffic_en,
    input  logic         fsw_tim_load,
    input  logic         fsw_init_busy,
    input  logic [175:0] cfg_tim,
    input  logic [ 15:0] cfg_tzqcal,
    input  logic         ref_derate,
    input  logic [ 15:0] ref_block,
    input  logic [  1:0] ref_urgent,
    input  logic [ 38:0] tb_req,
    input  logic [  2:0] tb_beat,
    input  logic [ 24:0] tb_steal,
    input  logic         tb_dqt_rank,
    input  logic [ 10:0] tb_ret,
    input  logic [144:0] tb_ecc,
    input  logic         arb_scrub_aged,
    input  logic [  1:0] tb_wr_hold,
    output logic [ 82:0] tb_obs,
    output logic [ 57:0] tb_tim_obs,
    output logic [ 24:0] tb_ecc_obs
);

  // Register order of cfg_tim, low byte first
  logic [7:0] cfg_field[22];

  always_comb begin
    for (int i = 0; i < 22; i++) cfg_field[i] = cfg_tim[8*i+:8];
  end

  // Arbiter side
  logic        arb_req_valid;
  logic [ 2:0] arb_req_kind;
  logic [ 1:0] arb_req_port;
  logic [ 3:0] arb_req_slot;
  logic [ 3:0] arb_req_qos;
  logic        arb_req_rank;
  logic [ 2:0] arb_req_bank;
  logic [15:0] arb_req_row;
  logic [ 4:0] arb_req_col;
  logic        arb_beat_valid;
  logic [ 1:0] arb_beat_index;

  assign {arb_req_valid, arb_req_kind, arb_req_port, arb_req_slot, arb_req_qos, arb_req_rank,
          arb_req_bank, arb_req_row, arb_req_col} = tb_req;
  assign {arb_beat_valid, arb_beat_index} = tb_beat;

  // Returns from the data path
  logic       dfi_wr_done_valid;
  logic [4:0] dfi_wr_done_entry;
  logic       dfi_merge_valid;
  logic [2:0] dfi_merge_line;
  logic       dfi_merge_fixed;

  assign {dfi_merge_fixed, dfi_wr_done_valid, dfi_wr_done_entry, dfi_merge_valid,
          dfi_merge_line} = tb_ret;

  // ECC unit side
  logic        ecc_on;
  logic        ecc_adm_use;
  logic [ 5:0] ecc_adm_line;
  logic        ecc_adm_fill;
  logic        ecc_adm_fill_rank;
  logic [ 2:0] ecc_adm_fill_bank;
  logic [15:0] ecc_adm_fill_row;
  logic [ 4:0] ecc_adm_fill_col;
  logic        ecc_adm_wait;
  logic [ 4:0] ecc_adm_wait_entry;
  logic        ecc_adm_wb;
  logic        ecc_adm_wb_full;
  logic        ecc_adm_wb_rank;
  logic [ 2:0] ecc_adm_wb_bank;
  logic [15:0] ecc_adm_wb_row;
  logic [ 4:0] ecc_adm_wb_col;
  logic        ecc_room;
  logic        ecc_fill_done_valid;
  logic [ 4:0] ecc_fill_done_entry;
  logic        ecc_copy_done_valid;
  logic [ 4:0] ecc_copy_done_entry;
  logic        ecc_col_hold;
  logic [63:0] ecc_copy_lines;

  assign {ecc_copy_lines, ecc_col_hold, ecc_copy_done_entry, ecc_copy_done_valid, ecc_fill_done_entry,
          ecc_fill_done_valid, ecc_room, ecc_adm_wb_rank, ecc_adm_wb_bank, ecc_adm_wb_row,
          ecc_adm_wb_col, ecc_adm_wb_full, ecc_adm_wb, ecc_adm_wait_entry, ecc_adm_wait,
          ecc_adm_fill_rank, ecc_adm_fill_bank, ecc_adm_fill_row, ecc_adm_fill_col, ecc_adm_fill,
          ecc_adm_line, ecc_adm_use, ecc_on} = tb_ecc;

  // Higher-priority source, always accepted when presented
  logic        steal_valid;
  logic [ 3:0] steal_cmd;
  logic        steal_rank;
  logic [ 2:0] steal_bank;
  logic [15:0] steal_row;

  assign {steal_valid, steal_cmd, steal_rank, steal_bank, steal_row} = tb_steal;

  // Scheduler and timing signals
  logic         sched_ready_rd;
  logic         sched_ready_wr;
  logic         sched_ready_rmw;
  logic         sched_ready_scrub;
  logic         sched_adm_valid;
  logic [  4:0] sched_adm_entry;
  logic [ 15:0] tim_act_ready;
  logic [ 15:0] tim_pre_ready;
  logic [ 15:0] tim_rd_ready;
  logic [ 15:0] tim_wr_ready;
  logic [ 15:0] tim_refpb_ready;
  logic [  1:0] tim_refab_ready;
  logic [  1:0] tim_prea_ready;
  logic [  1:0] tim_mr_ready;
  logic [  1:0] tim_mrr_ready;
  logic [  1:0] tim_zql_ready;
  logic         tim_ref_busy;
  logic         tim_spacing_busy;
  logic [ 15:0] tim_bank_open;
  logic [255:0] tim_bank_row;
  logic [ 15:0] sched_bank_busy;
  logic         sched_head_valid;
  logic         sched_head_rank;
  logic         sched_cmd_valid;
  logic [  3:0] sched_cmd;
  logic         sched_cmd_rank;
  logic [  2:0] sched_cmd_bank;
  logic [ 15:0] sched_cmd_row;
  logic [  4:0] sched_cmd_col;
  logic [  4:0] sched_cmd_entry;
  logic [  2:0] sched_cmd_kind;
  logic [  1:0] sched_cmd_port;
  logic [  3:0] sched_cmd_slot;
  logic [  2:0] sched_cmd_merge;
  logic         sched_idle;
  logic         sched_scrub_done;
  logic         sched_scrub_fixed;
  logic [  5:0] sched_count;
  logic [  2:0] sched_adm_line;
  logic         sched_adm_ecc;
  logic [  4:0] sched_adm_fill_entry;
  logic [  4:0] sched_adm_wb_entry;
  logic [  2:0] sched_adm_wb_merge;
  logic         sched_ready_ecc;
  logic         sched_cmd_ecc;
  logic [  5:0] sched_cmd_eline;

  // Command selection as the issue unit does it
  logic         dfi_sched_accept;
  logic         dfi_acc_valid;
  logic [  3:0] dfi_acc_cmd;
  logic         dfi_acc_rank;
  logic [  2:0] dfi_acc_bank;
  logic [ 15:0] dfi_acc_row;

  assign dfi_sched_accept = sched_cmd_valid && !steal_valid;
  assign dfi_acc_valid    = steal_valid || sched_cmd_valid;
  assign dfi_acc_cmd      = steal_valid ? steal_cmd : sched_cmd;
  assign dfi_acc_rank     = steal_valid ? steal_rank : sched_cmd_rank;
  assign dfi_acc_bank     = steal_valid ? steal_bank : sched_cmd_bank;
  assign dfi_acc_row      = steal_valid ? steal_row : sched_cmd_row;

  // A stolen MPC carries its operation in the bank field
  logic [3:0] dfi_acc_mrf;

  assign dfi_acc_mrf = (steal_valid && (steal_cmd == 4'd14)) ? {1'b0, steal_bank} : 4'd0;

  pdm_sched u_sched (
      .clk                 (clk),
      .rst_n               (rst_n),
      .cfg_wr_high         (cfg_wr_high),
      .cfg_wr_low          (cfg_wr_low),
      .cfg_starve          (cfg_starve),
      .cfg_high_qos        (cfg_high_qos),
      .fsw_traffic_en      (fsw_traffic_en),
      .arb_req_valid       (arb_req_valid),
      .arb_req_kind        (arb_req_kind),
      .arb_req_port        (arb_req_port),
      .arb_req_slot        (arb_req_slot),
      .arb_req_qos         (arb_req_qos),
      .arb_req_rank        (arb_req_rank),
      .arb_req_bank        (arb_req_bank),
      .arb_req_row         (arb_req_row),
      .arb_req_col         (arb_req_col),
      .arb_beat_valid      (arb_beat_valid),
      .arb_beat_index      (arb_beat_index),
      .sched_ready_rd      (sched_ready_rd),
      .sched_ready_wr      (sched_ready_wr),
      .sched_ready_rmw     (sched_ready_rmw),
      .sched_ready_scrub   (sched_ready_scrub),
      .arb_scrub_aged      (arb_scrub_aged),
      .sched_adm_valid     (sched_adm_valid),
      .sched_adm_entry     (sched_adm_entry),
      .sched_adm_ecc       (sched_adm_ecc),
      .ecc_on              (ecc_on),
      .ecc_adm_use         (ecc_adm_use),
      .ecc_adm_line        (ecc_adm_line),
      .ecc_adm_fill        (ecc_adm_fill),
      .ecc_adm_fill_rank   (ecc_adm_fill_rank),
      .ecc_adm_fill_bank   (ecc_adm_fill_bank),
      .ecc_adm_fill_row    (ecc_adm_fill_row),
      .ecc_adm_fill_col    (ecc_adm_fill_col),
      .ecc_adm_wait        (ecc_adm_wait),
      .ecc_adm_wait_entry  (ecc_adm_wait_entry),
      .ecc_adm_wb          (ecc_adm_wb),
      .ecc_adm_wb_full     (ecc_adm_wb_full),
      .ecc_adm_wb_rank     (ecc_adm_wb_rank),
      .ecc_adm_wb_bank     (ecc_adm_wb_bank),
      .ecc_adm_wb_row      (ecc_adm_wb_row),
      .ecc_adm_wb_col      (ecc_adm_wb_col),
      .ecc_room            (ecc_room),
      .sched_adm_fill_entry(sched_adm_fill_entry),
      .sched_adm_wb_entry  (sched_adm_wb_entry),
      .sched_adm_wb_merge  (sched_adm_wb_merge),
      .sched_ready_ecc     (sched_ready_ecc),
      .ecc_fill_done_valid (ecc_fill_done_valid),
      .ecc_fill_done_entry (ecc_fill_done_entry),
      .ecc_copy_done_valid (ecc_copy_done_valid),
      .ecc_copy_done_entry (ecc_copy_done_entry),
      .ecc_col_hold        (ecc_col_hold),
      .ecc_copy_lines      (ecc_copy_lines),
      .tim_act_ready       (tim_act_ready),
      .tim_pre_ready       (tim_pre_ready),
      .tim_rd_ready        (tim_rd_ready),
      .tim_wr_ready        (tim_wr_ready),
      .tim_bank_open       (tim_bank_open),
      .tim_bank_row        (tim_bank_row),
      .ref_block           (ref_block),
      .ref_urgent          (ref_urgent),
      .sched_bank_busy     (sched_bank_busy),
      .sched_head_valid    (sched_head_valid),
      .sched_head_rank     (sched_head_rank),
      .sched_cmd_valid     (sched_cmd_valid),
      .sched_cmd           (sched_cmd),
      .sched_cmd_rank      (sched_cmd_rank),
      .sched_cmd_bank      (sched_cmd_bank),
      .sched_cmd_row       (sched_cmd_row),
      .sched_cmd_col       (sched_cmd_col),
      .sched_cmd_entry     (sched_cmd_entry),
      .sched_cmd_kind      (sched_cmd_kind),
      .sched_cmd_port      (sched_cmd_port),
      .sched_cmd_slot      (sched_cmd_slot),
      .sched_cmd_merge     (sched_cmd_merge),
      .sched_cmd_ecc       (sched_cmd_ecc),
      .sched_cmd_eline     (sched_cmd_eline),
      .dfi_sched_accept    (dfi_sched_accept),
      .dfi_acc_valid       (dfi_acc_valid),
      .dfi_acc_cmd         (dfi_acc_cmd),
      .dfi_acc_rank        (dfi_acc_rank),
      .dfi_acc_bank        (dfi_acc_bank),
      .dfi_wr_hold         (tb_wr_hold),
      .dfi_wr_done_valid   (dfi_wr_done_valid),
      .dfi_wr_done_entry   (dfi_wr_done_entry),
      .dfi_merge_valid     (dfi_merge_valid),
      .dfi_merge_line      (dfi_merge_line),
      .dfi_merge_fixed     (dfi_merge_fixed),
      .sched_scrub_done    (sched_scrub_done),
      .sched_scrub_fixed   (sched_scrub_fixed),
      .sched_idle          (sched_idle),
      .sched_count         (sched_count)
  );

  pdm_timing u_timing (
      .clk             (clk),
      .rst_n           (rst_n),
      .fsw_tim_load    (fsw_tim_load),
      .fsw_init_busy   (fsw_init_busy),
      .cfg_trcd        (cfg_field[0]),
      .cfg_trppb       (cfg_field[1]),
      .cfg_trpab       (cfg_field[2]),
      .cfg_tras        (cfg_field[3]),
      .cfg_trc         (cfg_field[4]),
      .cfg_trrd        (cfg_field[5]),
      .cfg_tfaw        (cfg_field[6]),
      .cfg_trtp        (cfg_field[7]),
      .cfg_twrpre      (cfg_field[8]),
      .cfg_tccd        (cfg_field[9]),
      .cfg_trtrs       (cfg_field[10]),
      .cfg_trtw        (cfg_field[11]),
      .cfg_twtr        (cfg_field[12]),
      .cfg_twtrr       (cfg_field[13]),
      .cfg_tmrw        (cfg_field[14]),
      .cfg_tmrd        (cfg_field[15]),
      .cfg_trfcpb      (cfg_field[16]),
      .cfg_trfcab      (cfg_field[17]),
      .cfg_tpbr2pbr    (cfg_field[18]),
      .cfg_tmrr        (cfg_field[19]),
      .cfg_tzqlat      (cfg_field[20]),
      .cfg_derate      (cfg_field[21]),
      .cfg_tzqcal      (cfg_tzqcal),
      .ref_derate      (ref_derate),
      .dfi_acc_valid   (dfi_acc_valid),
      .dfi_acc_cmd     (dfi_acc_cmd),
      .dfi_acc_rank    (dfi_acc_rank),
      .dfi_acc_bank    (dfi_acc_bank),
      .dfi_acc_row     (dfi_acc_row),
      .dfi_acc_mrf     (dfi_acc_mrf),
      .fsw_dqt_rank    (tb_dqt_rank),
      .tim_act_ready   (tim_act_ready),
      .tim_pre_ready   (tim_pre_ready),
      .tim_rd_ready    (tim_rd_ready),
      .tim_wr_ready    (tim_wr_ready),
      .tim_refpb_ready (tim_refpb_ready),
      .tim_refab_ready (tim_refab_ready),
      .tim_prea_ready  (tim_prea_ready),
      .tim_mr_ready    (tim_mr_ready),
      .tim_mrr_ready   (tim_mrr_ready),
      .tim_zql_ready   (tim_zql_ready),
      .tim_mpc_rd_ready(),
      .tim_mpc_wr_ready(),
      .tim_ref_busy    (tim_ref_busy),
      .tim_spacing_busy(tim_spacing_busy),
      .tim_bank_open   (tim_bank_open),
      .tim_bank_row    (tim_bank_row)
  );

  // Admitted merge line, read inside the scheduler
  assign sched_adm_line = u_sched.sched_adm_line;

  // Observation buses, one read per cycle each
  assign tb_obs = {
    sched_ready_scrub,
    sched_count,
    sched_idle,
    sched_adm_entry,
    sched_ready_rmw,
    sched_ready_wr,
    sched_ready_rd,
    dfi_acc_row,
    dfi_acc_bank,
    dfi_acc_rank,
    dfi_acc_cmd,
    dfi_acc_valid,
    dfi_sched_accept,
    sched_cmd_merge,
    sched_cmd_kind,
    sched_cmd_entry,
    sched_cmd_col,
    sched_cmd_row,
    sched_cmd_bank,
    sched_cmd_rank,
    sched_cmd,
    sched_cmd_valid
  };

  assign tb_tim_obs = {
    sched_bank_busy,
    tim_bank_open,
    tim_zql_ready,
    tim_mrr_ready,
    tim_mr_ready,
    tim_prea_ready,
    tim_refab_ready,
    tim_refpb_ready
  };

  assign tb_ecc_obs = {
    sched_cmd_eline,
    sched_cmd_ecc,
    sched_adm_ecc,
    sched_adm_line,
    sched_ready_ecc,
    sched_adm_wb_merge,
    sched_adm_wb_entry,
    sched_adm_fill_entry
  };

endmodule

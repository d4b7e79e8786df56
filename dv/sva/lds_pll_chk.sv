module lds_pll_chk
  import lds_pkg::*;
  import lds_pll_pkg::*;
(
    input logic                                       clk,
    input logic                                       rst_n,
    input lane_ctl_t                                  xin_pll_ctl,
    input logic                                       xin_pll_accept,
    input lane_ctl_t                                  pll_bps_ctl,
    input lane_ctl_t                                  ctl_load,
    input lane_ctl_t                                  ctl_table,
    input lane_ctl_t                                  ctl_error,
    input logic        [PHASE_W-1:0]                  lane_phase,
    input logic        [INTEG_W-1:0]                  lane_integ,
    input logic        [INTEG_W-1:0]                  seed_entry,
    input logic        [INTEG_W-1:0]                  last_lane_integ,
    input logic        [INTEG_W-1:0]                  last_seed_entry,
    input logic                                       first_after_lock,
    input logic signed [ FREQ_W-1:0]                  correction,
    input logic                                       seed_busy,
    input iq_sample_t  [   POLS-1:0]                  iq_sample,
    input logic        [PHASE_W-1:0]                  head_entry,
    input logic                                       head_sof,
    input logic                                       head_table,
    input logic                                       head_write,
    input logic                                       head_write_table,
    input logic        [ LANE_W-1:0]                  head_write_sub_block,
    input logic        [        1:0]                  head_bind,
    input logic        [   POLS-1:0]                  iq_update,
    input cmat_t       [   POLS-1:0]                  iq_c,
    input logic signed [   POLS-1:0][2:0][STEP_W-1:0] iq_step,
    input logic                                       last_close,
    input logic                                       lane_departed,
    input logic                                       any_departed,
    input logic        [        1:0]                  lane_lock,
    input logic                                       held_close,
    input logic                                       close_parity,
    input logic                                       any_restart,
    input logic                                       window_kept,
    input logic                                       control_copied,
    input logic                                       c_copied,
    input logic                                       taps_picked
);

  localparam int unsigned LATENCY = 5;

  function automatic logic signed [C_W:0] c_plus_step(input logic signed [C_W-1:0] c,
                                                      input logic signed [STEP_W-1:0] step);
    return (C_W + 1)'(c) + (C_W + 1)'(step);
  endfunction

  function automatic logic c_out_of_range(input logic signed [C_W:0] sum);
    return sum > (C_W + 1)'((1 << (C_W - 1)) - 1) || sum < -(C_W + 1)'(1 << (C_W - 1));
  endfunction

  // input history for the latency check
  lane_ctl_t [LATENCY:1] history_q;
  logic [LATENCY:1] filled_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      history_q <= '0;
      filled_q  <= '0;
    end else begin
      history_q <= {history_q[LATENCY-1:1], xin_pll_ctl};
      filled_q  <= {filled_q[LATENCY-1:1], 1'b1};
    end
  end

  // head entries written since the sof of their table
  logic [1:0][LANES-1:0] written_q;
  logic accepted_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      written_q  <= '0;
      accepted_q <= 1'b1;
    end else begin
      if (head_sof) begin
        written_q[!head_table] <= '0;
      end
      if (head_write) begin
        written_q[head_write_table][head_write_sub_block] <= 1'b1;
      end
      if (xin_pll_accept) begin
        accepted_q <= 1'b1;
      end else if (head_sof) begin
        accepted_q <= 1'b0;
      end
    end
  end

  // every group copy holds the value of the pipeline it mirrors, in every cycle
  lane_control_copied :
  assert property (@(posedge clk) disable iff (!rst_n) control_copied);

  c_copied_to_groups :
  assert property (@(posedge clk) disable iff (!rst_n) c_copied);

  taps_pick_lane_j :
  assert property (@(posedge clk) disable iff (!rst_n) taps_picked);

  fixed_latency :
  assert property (@(posedge clk) disable iff (!rst_n)
    filled_q[LATENCY] |-> pll_bps_ctl == history_q[LATENCY]);

  error_four_symbols_back :
  assert property (@(posedge clk) disable iff (!rst_n)
    ctl_table.valid && ctl_table.j >= SYM_W'(4) |->
      ctl_error.valid && ctl_error.j + SYM_W'(4) == ctl_table.j);

  lanes_run_without_gap :
  assert property (@(posedge clk) disable iff (!rst_n)
    xin_pll_ctl.valid && !xin_pll_ctl.last |=> xin_pll_ctl.valid && !xin_pll_ctl.first &&
      xin_pll_ctl.j == $past(
      xin_pll_ctl.j
  ) + SYM_W'(1));

  head_loaded :
  assert property (@(posedge clk) disable iff (!rst_n)
    ctl_load.valid && ctl_load.first |=> lane_phase == $past(
      head_entry
  ));

  head_written_before_load :
  assert property (@(posedge clk) disable iff (!rst_n)
    ctl_load.valid && ctl_load.first |-> written_q[head_bind[ctl_load.buf_id]] == '1);

  // the seed of every lane is complete before the next superframe starts
  seed_settled_at_start :
  assert property (@(posedge clk) disable iff (!rst_n)
    xin_pll_ctl.valid && xin_pll_ctl.first |-> !seed_busy);

  seed_loaded :
  assert property (@(posedge clk) disable iff (!rst_n)
    ctl_load.valid && ctl_load.first |=> lane_integ == $past(
      seed_entry
  ) && last_lane_integ == $past(
      last_seed_entry
  ));

  // a lane that the departure check flags has its last segment flagged, which always goes into the odd flag
  departed_flags_last_segment :
  assert property (@(posedge clk) disable iff (!rst_n) last_close && lane_departed |=> lane_lock[1]);

  // a QPSK lane that is suspect when a segment closes flags that segment, whatever its count, unless
  // the segment settles the lane
  held_flags_segment :
  assert property (@(posedge clk) disable iff (!rst_n) held_close |=> lane_lock[$past(close_parity)]);
  // the early OR of the window starts equals the selects that the lanes load with
  window_start_registered :
  assert property (@(posedge clk) disable iff (!rst_n) ctl_load.valid && ctl_load.first |-> window_kept);

  departed_erase: cover property (@(posedge clk) disable iff (!rst_n) last_close && any_departed);
  departed_restart: cover property (@(posedge clk) disable iff (!rst_n)
    ctl_load.valid && ctl_load.first && any_restart);

  // every first superframe after a lock, whatever came before it, starts from 256 times its correction
  first_after_lock_from_correction :
  assert property (@(posedge clk) disable iff (!rst_n)
    xin_pll_ctl.valid && xin_pll_ctl.first && first_after_lock |-> ##2
      lane_integ == INTEG_W'($past(
      correction, 2
  )) <<< 8 && last_lane_integ == INTEG_W'($past(
      correction, 2
  )) <<< 8);

  // decision levels of the decimated samples
  function automatic logic level_ok(input logic signed [LEVEL_W-1:0] level, input fmt_e fmt);
    int limit;
    limit = (1 << bits_per_dim(fmt)) - 1;
    return level[0] && int'(level) <= limit && int'(level) >= -limit;
  endfunction

  for (genvar pol = 0; pol < POLS; pol++) begin : g_level
    iq_levels_odd_in_range :
    assert property (@(posedge clk) disable iff (!rst_n) iq_sample[pol].valid |-> level_ok(
        iq_sample[pol].level_i, iq_sample[pol].fmt
    ) && level_ok(
        iq_sample[pol].level_q, iq_sample[pol].fmt
    ));
  end

  one_accept_per_sof :
  assert property (@(posedge clk) disable iff (!rst_n) xin_pll_accept |-> !accepted_q || head_sof);

  for (genvar pol = 0; pol < POLS; pol++) begin : g_pol
    // C and step of the previous cycle, which an update pulse refers to
    cmat_t c_last_q;
    logic signed [2:0][STEP_W-1:0] step_last_q;
    logic signed [3:0][C_W:0] sum;
    logic [3:0] clip;

    always_ff @(posedge clk) begin
      c_last_q <= iq_c[pol];
      step_last_q <= iq_step[pol];
    end

    for (genvar n = 0; n < 4; n++) begin : g_sum
      assign sum[n]  = c_plus_step(c_last_q[n], step_last_q[(n+1)/2]);
      assign clip[n] = c_out_of_range(sum[n]);
    end

    off_diagonal_held_on_diagonal_clip :
    assert property (@(posedge clk) disable iff (!rst_n) iq_update[pol] && (clip[0] || clip[3]) |->
        iq_c[pol][1] == c_last_q[1] && iq_c[pol][2] == c_last_q[2]);

    off_diagonal_held: cover property (@(posedge clk) disable iff (!rst_n)
      iq_update[pol] && (clip[0] || clip[3]) && step_last_q[1] != '0);

    off_diagonal_stepped_otherwise :
    assert property (@(posedge clk) disable iff (!rst_n) iq_update[pol] && !clip[0] && !clip[3] |->
        (clip[1] || iq_c[pol][1] == sum[1][C_W-1:0]) && (clip[2] || iq_c[pol][2] == sum[2][C_W-1:0]));

    for (genvar n = 0; n < 4; n++) begin : g_element
      c_never_wraps :
      assert property (@(posedge clk) disable iff (!rst_n) iq_update[pol] |-> ($signed(
          $past(iq_step[pol][(n+1)/2])
      ) >= 0 ? $signed(
          iq_c[pol][n]
      ) >= $signed(
          $past(iq_c[pol][n])
      ) : $signed(
          iq_c[pol][n]
      ) <= $signed(
          $past(iq_c[pol][n])
      )));
    end
  end

endmodule

bind lds_pll lds_pll_chk u_lds_pll_chk (
    .clk(clk),
    .rst_n(rst_n),
    .xin_pll_ctl(xin_pll_ctl),
    .xin_pll_accept(xin_pll_accept),
    .pll_bps_ctl(pll_bps_ctl),
    .ctl_load(ctl_q[0]),
    .ctl_table(ctl_q[1]),
    .ctl_error(ctl_q[5]),
    .lane_phase(g_pol[0].g_lane[0].u_lane.phase_q),
    .lane_integ(g_pol[0].g_lane[0].u_lane.integ_q),
    .seed_entry(seed[0][0]),
    .last_lane_integ(g_pol[POLS-1].g_lane[LANES-1].u_lane.integ_q),
    .last_seed_entry(seed[POLS-1][LANES-1]),
    .first_after_lock(xin_pll_tag.hdr.first_after_lock),
    .correction(foe_pll_correction),
    .seed_busy(|u_seed.sample_stage),
    .iq_sample(sample),
    .head_entry(head_phase[0][0]),
    .head_sof(u_headphase.tap_sof),
    .head_table(u_headphase.table_sel_q),
    .head_write(&u_headphase.angle_valid && u_headphase.tag_pipe_q[HEAD_CORDIC_LATENCY-1].write),
    .head_write_table(u_headphase.tag_pipe_q[HEAD_CORDIC_LATENCY-1].table_sel),
    .head_write_sub_block(u_headphase.tag_pipe_q[HEAD_CORDIC_LATENCY-1].sub_block),
    .head_bind(u_headphase.table_bind_q),
    .iq_update(iq_mon_stat.update),
    .iq_c(iq_mon_stat.c),
    .iq_step({
      u_iqest.g_pol[1].step_q[u_iqest.g_pol[1].slot], u_iqest.g_pol[0].step_q[u_iqest.g_pol[0].slot]
    }),
    .last_close(lane_control_q[0].lock_valid && lane_control_q[0].lock_close &&
                lane_control_q[0].lock_last),
    .lane_departed(lane_departed[0][0]),
    .any_departed(|lane_departed),
    .lane_lock(pll_slip_lock[0][0]),
    .held_close(lane_control_q[0].lock_valid && lane_control_q[0].lock_close &&
                lane_control_q[0].lock_hold && g_pol[0].g_lane[0].u_lane.suspect_q &&
                !g_pol[0].g_lane[0].u_lane.settled),
    .close_parity(lane_control_q[0].lock_parity),
    .any_restart(!u_seed.first_q && |({u_seed.g_pol[1].restart_q, u_seed.g_pol[0].restart_q} & ~lane_lost_q)),
    .window_kept({u_seed.g_pol[1].windowed_q, u_seed.g_pol[0].windowed_q} ==
                 {!u_seed.first_q && |u_seed.g_pol[1].window_lane, !u_seed.first_q && |u_seed.g_pol[0].window_lane}),
    .control_copied(lane_control_q == {CONTROL_COPIES{lane_control(ctl_q, cfg_q)}}),
    .c_copied(c_matrix == {CONTROL_COPIES{iq_mon_stat.c}}),
    .taps_picked(sample_z[0] == lane_pq[0][ctl_q[OUT_STAGE].j[LANE_W-1:0]].p &&
                 sample_z[POLS-1] == lane_pq[POLS-1][ctl_q[OUT_STAGE].j[LANE_W-1:0]].p &&
                 error_tap[0] == lane_err[0][ctl_q[STAGES-1].j[LANE_W-1:0]] &&
                 error_tap[POLS-1] == lane_err[POLS-1][ctl_q[STAGES-1].j[LANE_W-1:0]])
);

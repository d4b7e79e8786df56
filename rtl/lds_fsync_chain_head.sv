module lds_fsync_chain_head
  import lds_pkg::*;
  import lds_fsync_pkg::*;
(
    input  logic                          clk,
    input  logic                          beat_valid,
    input  logic                          cfg_s_half,
    input  sum_t       [             2:0] head_sum,
    input  logic       [HEAD_TOTAL_W-1:0] head_energy,
    output hunt_head_t                    chain_out
);

  // stage i holds the head terms of the candidate that started i beats ago. the heads of
  // sub-blocks 0 to 2 fall inside the chain.
  hunt_head_t [B_MAX:0] chain_q;

  for (genvar stage = 0; stage <= B_MAX; stage++) begin : g_stage
    hunt_head_t previous;
    hunt_head_t next;

    if (stage == 0) begin : g_start
      assign previous = '0;
    end else begin : g_follow
      assign previous = chain_q[stage-1];
    end

    always_comb begin
      next = previous;
      for (int unsigned k = 0; k < 3; k++) begin
        if ((stage == k * B_MAX && !cfg_s_half) || (stage == k * (B_MAX / 2) && cfg_s_half)) begin
          next.zh.i = next.zh.i + head_sum[k].i;
          next.zh.q = next.zh.q + head_sum[k].q;
          next.eh   = next.eh + HEAD_TOTAL_W'(head_energy);
          if (k == 0 || HEAD_ENERGY_W'(head_energy) < next.weakest) begin
            next.weakest = HEAD_ENERGY_W'(head_energy);
          end
        end
      end
    end

    always_ff @(posedge clk) begin
      if (beat_valid) begin
        chain_q[stage] <= next;
      end
    end
  end

  assign chain_out = chain_q[B_MAX];

endmodule

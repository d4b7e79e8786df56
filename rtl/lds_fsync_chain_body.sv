module lds_fsync_chain_body
  import lds_pkg::*;
  import lds_fsync_pkg::*;
(
    input  logic                                                            clk,
    input  logic                                                            beat_valid,
    input  logic                                                            cfg_s_half,
    input  logic       [     ESUM_W-1:0]                                    head_energy,
    input  sum_t       [BODY_STAGES-1:0][BODY_SLOTS-1:0]                    body_term,
    input  logic       [BODY_STAGES-1:0][BODY_SLOTS-1:0][PAIR_ENERGY_W-1:0] body_energy,
    output hunt_body_t                                                      chain_out
);

  // stage i holds the in-body sum and the energy of the candidate that started i beats ago.
  // pilots of sub-block 0 are added up to stage B_MAX.
  hunt_body_t [B_MAX:0] chain_q;

  for (genvar stage = 0; stage <= B_MAX; stage++) begin : g_stage
    localparam int unsigned RANK = body_stage(stage) ? body_rank(stage) : 0;

    hunt_body_t previous;
    hunt_body_t next;

    if (stage == 0) begin : g_start
      assign previous = '0;
    end else begin : g_follow
      assign previous = chain_q[stage-1];
    end

    always_comb begin
      next = previous;

      // heads of sub-blocks 0 to 2
      for (int unsigned k = 0; k < 3; k++) begin
        if ((stage == k * B_MAX && !cfg_s_half) || (stage == k * (B_MAX / 2) && cfg_s_half)) begin
          next.e = next.e + head_energy;
        end
      end

      // in-body pilots, picked by the hunt for this lane
      if (body_stage(stage)) begin
        for (int unsigned slot = 0; slot < BODY_SLOTS; slot++) begin
          next.w.i = next.w.i + body_term[RANK][slot].i;
          next.w.q = next.w.q + body_term[RANK][slot].q;
          next.e   = next.e + ESUM_W'(body_energy[RANK][slot]);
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

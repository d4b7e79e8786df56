module lds_fsync_state
  import lds_pkg::*;
#(
    parameter int unsigned TAG_W = 2
) (
    input  logic                    clk,
    input  logic                    rst_n,
    input  logic                    advance,
    input  logic                    result_valid,
    input  logic        [TAG_W-1:0] result_tag,
    input  logic                    result_match,
    input  logic                    hunt_hit,
    input  logic                    hunt_ready,
    input  logic        [      3:0] sync_k,
    input  logic        [      3:0] sync_l,
    output sync_state_e             state,
    output sync_state_e             state_next,
    output logic        [TAG_W-1:0] epoch,
    output logic                    hit_take,
    output logic                    drop,
    output logic                    gained,
    output logic                    lost,
    output logic                    miss_event
);

  sync_state_e state_q;
  logic [3:0] count_q;
  logic [TAG_W-1:0] epoch_q;
  logic [3:0] count_n;
  logic result_ok;

  // only results of the current framing count
  assign result_ok = result_valid && (result_tag == epoch_q);

  always_comb begin
    state_next = state_q;
    count_n = count_q;
    hit_take = 1'b0;
    drop = 1'b0;
    gained = 1'b0;
    lost = 1'b0;
    miss_event = 1'b0;
    case (state_q)
      SYNC_VERIFY: begin
        if (result_ok) begin
          if (result_match) begin
            if ({1'b0, count_q} + 5'd1 >= {1'b0, sync_k}) begin
              state_next = SYNC_LOCK;
              count_n = '0;
              gained = 1'b1;
            end else begin
              count_n = count_q + 1'b1;
            end
          end else begin
            state_next = SYNC_HUNT;
            count_n = '0;
            drop = 1'b1;
            miss_event = 1'b1;
          end
        end
      end
      SYNC_LOCK: begin
        if (result_ok) begin
          // a match takes back one miss, to keep chance matches in noise from holding the lock
          if (result_match) begin
            if (count_q != '0) begin
              count_n = count_q - 1'b1;
            end
          end else begin
            miss_event = 1'b1;
            if ({1'b0, count_q} + 5'd1 >= {1'b0, sync_l}) begin
              state_next = SYNC_HUNT;
              count_n = '0;
              drop = 1'b1;
              lost = 1'b1;
            end else begin
              count_n = count_q + 1'b1;
            end
          end
        end
      end
      default: begin
        if (hunt_hit && hunt_ready) begin
          state_next = SYNC_VERIFY;
          count_n = '0;
          hit_take = 1'b1;
        end
      end
    endcase
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= SYNC_HUNT;
      count_q <= '0;
      epoch_q <= '0;
    end else if (advance) begin
      state_q <= state_next;
      count_q <= count_n;
      if (hit_take) begin
        epoch_q <= epoch_q + 1'b1;
      end
    end
  end

  assign state = state_q;
  assign epoch = epoch_q;

endmodule

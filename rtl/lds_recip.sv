module lds_recip #(
    parameter int unsigned DEN_W = 16,
    parameter int unsigned QUO_W = 14
) (
    input  logic             clk,
    input  logic             rst_n,
    input  logic             start,
    input  logic [DEN_W-1:0] start_rem,
    input  logic [QUO_W-1:0] start_low,
    input  logic [DEN_W-1:0] start_den,
    output logic             busy,
    output logic             done,
    output logic [QUO_W-1:0] quotient,
    output logic [QUO_W-1:0] quotient_next
);

  localparam int unsigned STEPS = QUO_W / 2;
  localparam int unsigned COUNT_W = $clog2(STEPS + 1);
  localparam int unsigned LOW_W = QUO_W;

  if (QUO_W % 2 != 0) begin : g_odd_width
    $error("lds_recip finds two quotient bits per cycle and needs an even QUO_W");
  end

  logic [COUNT_W-1:0] count_q;
  logic [DEN_W-1:0] rem_q;
  logic [DEN_W-1:0] den_q;
  logic [LOW_W-1:0] low_q;
  logic [LOW_W-1:0] work_q;

  logic [DEN_W-1:0] rem_cur;
  logic [DEN_W-1:0] den_cur;
  logic [LOW_W-1:0] low_cur;
  logic [LOW_W-1:0] work_cur;
  logic [DEN_W-1:0] rem_next;
  logic [LOW_W-1:0] work_next;
  logic last;

  assign busy = count_q != '0;

  // the first two quotient bits are found in the start cycle
  always_comb begin
    if (start) begin
      rem_cur  = start_rem;
      den_cur  = start_den;
      low_cur  = start_low;
      work_cur = '0;
    end else begin
      rem_cur  = rem_q;
      den_cur  = den_q;
      low_cur  = low_q;
      work_cur = work_q;
    end
  end

  // two restoring steps
  always_comb begin
    logic [  DEN_W:0] trial;
    logic [DEN_W-1:0] rem;
    logic [LOW_W-1:0] work;
    rem  = rem_cur;
    work = work_cur;
    for (int unsigned step = 0; step < 2; step++) begin
      trial = {rem, low_cur[LOW_W-1-step]};
      work  = work << 1;
      if (trial >= {1'b0, den_cur}) begin
        trial   = trial - {1'b0, den_cur};
        work[0] = 1'b1;
      end
      rem = trial[DEN_W-1:0];
    end
    rem_next  = rem;
    work_next = work;
  end

  assign last = start ? (STEPS == 1) : (count_q == COUNT_W'(1));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      count_q <= '0;
      done <= 1'b0;
    end else begin
      done <= (start || busy) && last;
      if (start) begin
        count_q <= COUNT_W'(STEPS - 1);
      end else if (busy) begin
        count_q <= count_q - 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (start || busy) begin
      rem_q  <= rem_next;
      den_q  <= den_cur;
      low_q  <= low_cur << 2;
      work_q <= work_next;
    end
  end

  assign quotient_next = ((start || busy) && last) ? work_next : quotient;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      quotient <= '0;
    end else begin
      quotient <= quotient_next;
    end
  end

endmodule

module tb;
  import lds_pkg::*;
  import lds_bps_pkg::*;

  localparam int unsigned MAX_CYCLES = 8192;
  localparam int unsigned MAX_SYMBOLS = 4096;

  typedef struct packed {
    logic reset;
    logic valid;
    logic first;
    logic last;
    logic [8:0] j;
    logic buf_id;
    logic [1:0] fmt;
    logic b16;
    logic narrow;
    logic [5:0] m;
    logic s_half;
    logic [14:0] seed;
    lanes_pq_t pq;
  } in_word_t;

  logic clk;
  logic rst_n;
  lane_ctl_t pll_bps_ctl;
  lanes_pq_t pll_bps_pq;
  sf_tag_t pll_bps_tag;
  lane_ctl_t pll_bps_next_ctl;
  cfg_t pll_bps_next_cfg;
  lane_ctl_t bps_slip_ctl;
  lanes_pq_t bps_slip_pq;
  sf_tag_t bps_slip_tag;
  angles_t bps_slip_angle;
  fits_t bps_slip_fit;
  lane_ctl_t bps_slip_next_ctl;
  cfg_t bps_slip_next_cfg;

  lds_bps u_dut (
      .clk              (clk),
      .rst_n            (rst_n),
      .pll_bps_ctl      (pll_bps_ctl),
      .pll_bps_pq       (pll_bps_pq),
      .pll_bps_tag      (pll_bps_tag),
      .pll_bps_next_ctl (pll_bps_next_ctl),
      .pll_bps_next_cfg (pll_bps_next_cfg),
      .bps_slip_ctl     (bps_slip_ctl),
      .bps_slip_pq      (bps_slip_pq),
      .bps_slip_tag     (bps_slip_tag),
      .bps_slip_angle   (bps_slip_angle),
      .bps_slip_fit     (bps_slip_fit),
      .bps_slip_next_ctl(bps_slip_next_ctl),
      .bps_slip_next_cfg(bps_slip_next_cfg)
  );

  in_word_t stimulus[MAX_CYCLES];
  lanes_pq_t expected[MAX_SYMBOLS];
  angles_t expected_angle[MAX_SYMBOLS];
  fits_t expected_fit[MAX_SYMBOLS];
  lane_ctl_t sent_ctl[MAX_CYCLES];
  logic [14:0] sent_seed[MAX_CYCLES];
  int cycles;
  int symbols;
  int cycle;
  int checked;
  int errors;
  string vec;
  string name;
  sf_tag_t tag_next;

  initial begin
    clk = 1'b0;
    forever #1 clk = !clk;
  end

  function automatic lane_ctl_t make_ctl(input in_word_t word);
    return
    '{
        valid: word.valid,
        first: word.first,
        last: word.last,
        j: SYM_W'(word.j),
        buf_id: word.buf_id
    }
    ;
  endfunction

  // the next-cycle ports lead the control and the tag by one cycle
  task automatic drive_ahead(input int index);
    in_word_t word;
    word = (index < cycles) ? stimulus[index] : '0;
    pll_bps_next_ctl <= make_ctl(word);
    if (word.valid && word.first) begin
      tag_next = '0;
      tag_next.hdr.cfg.fmt = fmt_e'(word.fmt);
      tag_next.hdr.cfg.bps_b16 = word.b16;
      tag_next.hdr.cfg.bps_narrow = word.narrow;
      tag_next.hdr.cfg.bps_m = word.m;
      tag_next.hdr.cfg.s_half = word.s_half;
      tag_next.hdr.cfg.seed = word.seed;
    end
    pll_bps_next_cfg <= tag_next.hdr.cfg;
  endtask

  task automatic drive(input int index);
    in_word_t word;
    word = (index < cycles) ? stimulus[index] : '0;
    rst_n <= !word.reset;
    if (word.reset) begin
      for (int past = 0; past < index; past++) begin
        sent_ctl[past].valid = 1'b0;
      end
    end
    pll_bps_ctl <= make_ctl(word);
    pll_bps_pq  <= word.pq;
    pll_bps_tag <= tag_next;
    drive_ahead(index + 1);
    sent_ctl[index] = '{
        valid: word.valid,
        first: word.first,
        last: word.last,
        j: SYM_W'(word.j),
        buf_id: word.buf_id
    };
    sent_seed[index] = word.seed;
  endtask

  initial begin
    int file;
    int count;
    if (!$value$plusargs("vec=%s", vec)) begin
      $fatal(1, "FAIL no +vec");
    end
    if (!$value$plusargs("case=%s", name)) begin
      name = "wide32";
    end
    file = $fopen({vec, "/", name, "_len.txt"}, "r");
    if (file == 0) begin
      $fatal(1, "FAIL cannot open the vectors of %s", name);
    end
    count = $fscanf(file, "%d %d", cycles, symbols);
    $fclose(file);
    if (count != 2 || cycles > MAX_CYCLES || symbols > MAX_SYMBOLS || symbols == 0) begin
      $fatal(1, "FAIL bad vector length");
    end
    $readmemh({vec, "/", name, "_in.hex"}, stimulus, 0, cycles - 1);
    $readmemh({vec, "/", name, "_exp.hex"}, expected, 0, symbols - 1);
    $readmemh({vec, "/", name, "_ang.hex"}, expected_angle, 0, symbols - 1);
    $readmemh({vec, "/", name, "_fit.hex"}, expected_fit, 0, symbols - 1);

    rst_n = 1'b0;
    pll_bps_ctl = '0;
    pll_bps_pq = '0;
    pll_bps_tag = '0;
    pll_bps_next_ctl = '0;
    pll_bps_next_cfg = '0;
    tag_next = '0;
    checked = 0;
    errors = 0;
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    drive_ahead(0);
    @(posedge clk);
    cycle = 0;
    drive(0);
    while (cycle < cycles + LATENCY + 4) begin
      @(posedge clk);
      check(cycle);
      cycle++;
      drive(cycle);
    end
    if (checked != symbols) begin
      $display("FAIL %0d output symbols checked, %0d expected", checked, symbols);
      errors++;
    end
    if (errors == 0) begin
      $display("TEST PASSED %s: %0d symbols over %0d cycles", name, checked, cycles);
    end
    $finish;
  end

  task automatic check(input int index);
    lane_ctl_t want;
    want = (index >= LATENCY && index - LATENCY < cycles) ? sent_ctl[index-LATENCY] : '0;
    if (bps_slip_ctl.valid !== want.valid || (want.valid && bps_slip_ctl !== want)) begin
      if (errors < 10) begin
        $display("FAIL cycle %0d control %p, expected %p", index, bps_slip_ctl, want);
      end
      errors++;
    end
    if (bps_slip_ctl.valid === 1'b1) begin
      if (checked >= symbols) begin
        $display("FAIL cycle %0d output beyond the expected symbols", index);
        errors++;
      end else begin
        if (bps_slip_pq !== expected[checked]) begin
          if (errors < 10) begin
            report_pq(index, checked);
          end
          errors++;
        end
        if (bps_slip_angle !== expected_angle[checked]) begin
          if (errors < 10) begin
            $display("FAIL cycle %0d symbol %0d turned phase %h, expected %h", index, checked,
                     bps_slip_angle, expected_angle[checked]);
          end
          errors++;
        end
        if (bps_slip_fit !== expected_fit[checked]) begin
          if (errors < 10) begin
            $display("FAIL cycle %0d symbol %0d misfit %h, expected %h", index, checked, bps_slip_fit,
                     expected_fit[checked]);
          end
          errors++;
        end
        if (bps_slip_ctl.first && bps_slip_tag.hdr.cfg.seed !== sent_seed[index-LATENCY]) begin
          $display("FAIL cycle %0d tag seed %h, expected %h", index, bps_slip_tag.hdr.cfg.seed,
                   sent_seed[index-LATENCY]);
          errors++;
        end
        checked++;
      end
    end
  endtask

  task automatic report_pq(input int index, input int symbol);
    for (int lane = 0; lane < LANES; lane++) begin
      if (bps_slip_pq.x[lane] !== expected[symbol].x[lane]) begin
        $display(
            "FAIL cycle %0d symbol %0d j %0d lane %0d X p'' %0d %0d q'' %0d %0d, expected %0d %0d %0d %0d",
            index, symbol, bps_slip_ctl.j, lane, bps_slip_pq.x[lane].p.i, bps_slip_pq.x[lane].p.q,
            bps_slip_pq.x[lane].q.i, bps_slip_pq.x[lane].q.q, expected[symbol].x[lane].p.i,
            expected[symbol].x[lane].p.q, expected[symbol].x[lane].q.i,
            expected[symbol].x[lane].q.q);
      end
      if (bps_slip_pq.y[lane] !== expected[symbol].y[lane]) begin
        $display(
            "FAIL cycle %0d symbol %0d j %0d lane %0d Y p'' %0d %0d q'' %0d %0d, expected %0d %0d %0d %0d",
            index, symbol, bps_slip_ctl.j, lane, bps_slip_pq.y[lane].p.i, bps_slip_pq.y[lane].p.q,
            bps_slip_pq.y[lane].q.i, bps_slip_pq.y[lane].q.q, expected[symbol].y[lane].p.i,
            expected[symbol].y[lane].p.q, expected[symbol].y[lane].q.i,
            expected[symbol].y[lane].q.q);
      end
    end
  endtask

  // watchdog
  initial begin
    #(4 * MAX_CYCLES + 1000);
    $display("FAIL watchdog");
    $fatal(1, "FAIL watchdog");
  end

endmodule

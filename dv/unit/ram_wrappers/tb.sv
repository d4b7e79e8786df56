module tb;

  localparam int unsigned OPS = 20000;

  logic clk = 1'b0;
  int   errors = 0;
  int   reads_checked = 0;

  always #5 clk = ~clk;

  task automatic fail(input string what);
    errors++;
    if (errors <= 20) begin
      $display("FAIL %s", what);
    end
  endtask

  // single port: the transposer banks, a deep narrow array and one below the macro threshold
  localparam int unsigned CASES = 4;
  localparam int unsigned DEPTHS[CASES] = '{512, 512, 3000, 64};
  localparam int unsigned WIDTHS[CASES] = '{40, 96, 20, 60};

  for (genvar index = 0; index < CASES; index++) begin : g_case
    localparam int unsigned DEPTH = DEPTHS[index];
    localparam int unsigned WIDTH = WIDTHS[index];
    localparam int unsigned ADDR_W = $clog2(DEPTH);

    logic ce;
    logic we;
    logic [ADDR_W-1:0] addr;
    logic [WIDTH-1:0] wdata;
    logic [WIDTH-1:0] rdata;
    logic [WIDTH-1:0] model[DEPTH];
    logic [DEPTH-1:0] known = '0;
    logic check_q = 1'b0;
    logic [WIDTH-1:0] expect_q;

    lds_ram_sp #(
        .DEPTH(DEPTH),
        .WIDTH(WIDTH)
    ) u_ram (
        .clk  (clk),
        .ce   (ce),
        .we   (we),
        .addr (addr),
        .wdata(wdata),
        .rdata(rdata)
    );

    always @(posedge clk) begin
      if (check_q) begin
        reads_checked++;
        if (rdata !== expect_q) fail($sformatf("single-port read, %0d x %0d", DEPTH, WIDTH));
      end
      check_q  <= ce && !we && known[addr];
      expect_q <= model[addr];
      if (ce && we) begin
        model[addr] = wdata;
        known[addr] = 1'b1;
      end
    end

    always @(negedge clk) begin
      ce = $urandom_range(3) != 0;
      we = $urandom_range(1);
      addr = ADDR_W'($urandom_range(DEPTH - 1));
      wdata = WIDTH'({$urandom, $urandom, $urandom});
    end
  end

  // 1R1W: a window-sized array over two tile columns, read and write of one address collide often
  localparam int unsigned RF_DEPTH = 48;
  localparam int unsigned RF_WIDTH = 100;

  logic rf_we;
  logic rf_re;
  logic [5:0] rf_waddr;
  logic [5:0] rf_raddr;
  logic [RF_WIDTH-1:0] rf_wdata;
  logic [RF_WIDTH-1:0] rf_rdata;
  logic [RF_WIDTH-1:0] rf_model[RF_DEPTH];
  logic [RF_DEPTH-1:0] rf_known = '0;
  logic rf_check_q = 1'b0;
  logic [RF_WIDTH-1:0] rf_expect_q;

  lds_ram_1r1w #(
      .DEPTH(RF_DEPTH),
      .WIDTH(RF_WIDTH)
  ) u_rf (
      .clk  (clk),
      .we   (rf_we),
      .waddr(rf_waddr),
      .wdata(rf_wdata),
      .re   (rf_re),
      .raddr(rf_raddr),
      .rdata(rf_rdata)
  );

  always @(posedge clk) begin
    if (rf_check_q) begin
      reads_checked++;
      if (rf_rdata !== rf_expect_q) fail("1r1w read");
    end
    rf_check_q  <= rf_re && rf_known[rf_raddr];
    rf_expect_q <= rf_model[rf_raddr];
    if (rf_we) begin
      rf_model[rf_waddr] = rf_wdata;
      rf_known[rf_waddr] = 1'b1;
    end
  end

  always @(negedge clk) begin
    rf_we = $urandom_range(1);
    rf_re = $urandom_range(3) != 0;
    rf_waddr = 6'($urandom_range(RF_DEPTH - 1));
    rf_raddr = ($urandom_range(3) == 0) ? rf_waddr : 6'($urandom_range(RF_DEPTH - 1));
    rf_wdata = RF_WIDTH'({$urandom, $urandom, $urandom, $urandom});
  end

  initial begin
    repeat (OPS) @(posedge clk);
    if (reads_checked < OPS) fail($sformatf("only %0d reads checked", reads_checked));
    $display("%0d reads checked", reads_checked);
    if (errors != 0) begin
      $display("FAIL %0d mismatches", errors);
      $fatal(1);
    end
    $display("TEST PASSED");
    $finish;
  end

  // the wrapper must pick the documented macros
  initial begin
    if (g_case[0].u_ram.g_macro.KIND != 4) fail("512 x 40 is not two fakeram_256x64");
    if (g_case[1].u_ram.g_macro.KIND != 5) fail("512 x 96 is not two fakeram_256x128");
    if (g_case[0].u_ram.g_macro.ROWS * g_case[0].u_ram.g_macro.COLS != 2)
      fail("512 x 40 tile count");
    if (g_case[1].u_ram.g_macro.ROWS * g_case[1].u_ram.g_macro.COLS != 2)
      fail("512 x 96 tile count");
  end

endmodule

// vectors shared by every testbench of this driver
task automatic read_beats(output string vec, output string set);
  if (!$value$plusargs("vec=%s", vec)) $fatal(1, "FAIL no +vec");
  if (!$value$plusargs("set=%s", set)) $fatal(1, "FAIL no +set");
  $readmemh({vec, "/", set, "_ctl.hex"}, ctl_mem);
  $readmemh({vec, "/", set, "_data.hex"}, data_mem);
  $readmemh({vec, "/", set, "_hdr.hex"}, hdr_mem);
  $readmemh({vec, "/", set, "_count.hex"}, count_mem);
  beats = count_mem[0];
  reset_beat = count_mem[2];
  reset_sf = count_mem[3];
endtask

// out_t beats from ctl_mem and data_mem, with the gaps of the ctl words and the reset at reset_beat
task automatic drive_beats();
  int unsigned sf;
  in_beat = '0;
  in_hdr = '0;
  repeat (3) @(posedge clk);
  rst_n <= 1'b1;
  @(posedge clk);

  sf = 0;
  for (int unsigned index = 0; index < beats; index++) begin
    logic [CTL_W-1:0] ctl;
    ctl = ctl_mem[index];
    if (reset_beat != 0 && index == reset_beat) begin
      in_beat <= '0;
      rst_n <= 1'b0;
      mid_reset <= 1'b1;
      repeat (3) @(posedge clk);
      rst_n <= 1'b1;
    end

    for (int unsigned gap = 0; gap < ctl[7:0]; gap++) begin
      in_beat <= '0;
      in_hdr  <= 'x;
      @(posedge clk);
    end

    in_beat.valid <= 1'b1;
    in_beat.sof   <= ctl[8];
    in_beat.eof   <= ctl[9];
    in_beat.beat  <= ctl[10+:BEAT_W];
    in_beat.pilot <= ctl[20+:LANES];
    in_beat.erase <= ctl[20+LANES+:2*LANES];
    in_beat.data  <= data_mem[index];
    if (ctl[8]) begin
      in_hdr <= sof_hdr(sf);
      sf++;
    end else begin
      in_hdr <= 'x;
    end
    enter_cycle[index] = cycle;
    @(posedge clk);
  end

  in_beat <= '0;
  in_hdr  <= 'x;
endtask

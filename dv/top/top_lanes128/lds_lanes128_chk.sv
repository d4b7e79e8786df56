module lds_lanes128_chk;
  import lds_pkg::*;

  localparam int unsigned SETTLE_CYCLES = 3 * S_MAX + 300;
  localparam real C_ONE = 16384.0;
  localparam real MODEL_C_ONE = 1048576.0;

  // case keys
  int no_reference;
  int model_ber_e9;
  int model_snr_cdb;
  int ber_min_errors;
  int c_read_cycle;
  int c_limit_permille;
  int c_model[8];
  int status_check_cycle;
  int status_expect;
  int penalty_min_percent;
  int reference_ber_errors;
  int reference_ber_bits;
  bit keys_read = 1'b0;
  bit status_done = 1'b0;
  bit c_done = 1'b0;
  bit checks_done = 1'b0;

  function automatic void read_keys();
    no_reference = tb.meta_key("no_reference", 0);
    model_ber_e9 = tb.meta_key("model_ber_e9", -1);
    model_snr_cdb = tb.meta_key("model_snr_cdb", -1);
    ber_min_errors = tb.meta_key("ber_min_errors", -1);
    c_read_cycle = tb.meta_key("c_read_cycle", -1);
    c_limit_permille = tb.meta_key("c_limit_permille", -1);
    status_check_cycle = tb.meta_key("status_check_cycle", -1);
    status_expect = tb.meta_key("status_expect", -1);
    penalty_min_percent = tb.meta_key("penalty_min_percent", -1);
    reference_ber_errors = tb.meta_key("reference_ber_errors", -1);
    reference_ber_bits = tb.meta_key("reference_ber_bits", -1);
    foreach (c_model[i]) c_model[i] = tb.meta_key($sformatf("c_model_%0d", i), 0);
    keys_read = 1'b1;
  endfunction

  function automatic real c_field(input logic [31:0] word, input int half);
    return real'($signed(word[16*half+:16])) / C_ONE;
  endfunction

  // c read back through apb against the converged floating-point c, frobenius norm per polarization
  task automatic check_c();
    logic [31:0] words[4];
    real seen[8];
    real expected;
    real distance;
    real norm;
    real limit;
    for (int r = 0; r < 4; r++) tb.apb_read(12'h120 + 12'(4 * r), words[r]);
    for (int e = 0; e < 8; e++) seen[e] = c_field(words[e/2], e % 2);
    limit = real'(c_limit_permille) / 1000.0;
    for (int pol = 0; pol < int'(POLS); pol++) begin
      distance = 0.0;
      norm = 0.0;
      for (int e = 4 * pol; e < 4 * pol + 4; e++) begin
        expected = real'(c_model[e]) / MODEL_C_ONE;
        distance += (seen[e] - expected) * (seen[e] - expected);
        norm += expected * expected;
      end
      distance = $sqrt(distance);
      norm = $sqrt(norm);
      $display("C %s at input cycle %0d: (%.5f %.5f %.5f %.5f), model (%.5f %.5f %.5f %.5f)",
               (pol == 1) ? "Y" : "X", tb.in_cycle, seen[4*pol], seen[4*pol+1], seen[4*pol+2], seen[4*pol+3],
               real'(c_model[4*pol]) / MODEL_C_ONE, real'(c_model[4*pol+1]) / MODEL_C_ONE,
               real'(c_model[4*pol+2]) / MODEL_C_ONE, real'(c_model[4*pol+3]) / MODEL_C_ONE);
      $display("C %s distance %.2f%%, limit %.1f%%", (pol == 1) ? "Y" : "X", 100.0 * distance / norm, 100.0 * limit);
      if (norm == 0.0 || distance > limit * norm)
        tb.fail($sformatf("C of %s is %.2f%% from the model's converged C, limit %.1f%%", (pol == 1) ? "Y" : "X",
                          100.0 * distance / norm, 100.0 * limit));
    end
  endtask

  task automatic check_status();
    logic [31:0] status;
    tb.apb_read(12'h104, status);
    $display("STATUS 0x%08h at input cycle %0d, sync state %0d expected", status, tb.in_cycle, status_expect);
    if (int'(status[1:0]) != status_expect)
      tb.fail($sformatf("sync state %0d at input cycle %0d, expected %0d", status[1:0], tb.in_cycle, status_expect));
  endtask

  task automatic in_stream_checks();
    if (status_check_cycle >= 0) begin
      wait (tb.in_cycle >= status_check_cycle);
      check_status();
      status_done = 1'b1;
    end
    if (c_read_cycle >= 0) begin
      if (c_limit_permille < 0) tb.fail("c_read_cycle given without c_limit_permille");
      else begin
        wait (tb.in_cycle >= c_read_cycle);
        check_c();
        c_done = 1'b1;
      end
    end
  endtask

  task automatic final_checks();
    real rtl_ber;
    real reference_ber;

    if (status_check_cycle >= 0 && !status_done) tb.fail("STATUS not read: the stream ended before its cycle");
    if (c_read_cycle >= 0 && !c_done) tb.fail("C not read: the stream ended before its cycle");

    if (no_reference != 0)
      tb.fail($sformatf("no reference: the floating-point model gives BER %.3e at %.2f dB, not 1e-3",
                        real'(model_ber_e9) * 1.0e-9, real'(model_snr_cdb) / 100.0));

    if (ber_min_errors >= 0) begin
      $display("%0d bit errors, lower limit %0d", tb.ber_errors, ber_min_errors);
      if (tb.ber_errors < longint'(ber_min_errors))
        tb.fail($sformatf("%0d bit errors below the lower limit of %0d", tb.ber_errors, ber_min_errors));
    end

    if (penalty_min_percent >= 0) begin
      rtl_ber = (tb.ber_bits > 0) ? real'(tb.ber_errors) / real'(tb.ber_bits) : 0.0;
      reference_ber = (reference_ber_bits > 0) ? real'(reference_ber_errors) / real'(reference_ber_bits) : 0.0;
      $display("penalty of C frozen at identity: BER %.3e against %.3e adaptive, ratio %.2f, at least %.2f",
               rtl_ber, reference_ber, (reference_ber > 0.0) ? rtl_ber / reference_ber : 0.0,
               real'(penalty_min_percent) / 100.0);
      if (reference_ber_bits <= 0 || tb.ber_bits == 0) tb.fail("penalty not measured: no reference or no bits");
      else if (100.0 * rtl_ber < real'(penalty_min_percent) * reference_ber)
        tb.fail($sformatf("penalty ratio %.2f below %.2f", rtl_ber / reference_ber,
                          real'(penalty_min_percent) / 100.0));
    end
    checks_done = 1'b1;
  endtask

  initial begin
    wait (tb.stream_started);
    read_keys();
    fork
      in_stream_checks();
    join_none
    wait (tb.stream_done);
    fork
      wait (tb.out_count >= tb.meta_out_beats);
      repeat (SETTLE_CYCLES) @(posedge tb.clk);
    join_any
    disable fork;
    final_checks();
  end

  final if (!checks_done) $display("FAIL product-size checks did not run");

endmodule

bind tb lds_lanes128_chk lanes128_chk ();

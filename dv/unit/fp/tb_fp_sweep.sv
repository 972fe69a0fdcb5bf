// Sweep of every significand through the reciprocal and root units against float64.
module tb_fp_sweep;

  import dgs_pkg::*;

  localparam int unsigned Inputs = 1 << 24;  // 23 fraction bits and one exponent parity bit
  localparam int unsigned MaxLat = FpSqrtLat;
  localparam int unsigned WatchdogCycles = Inputs + 100;
  localparam real RcpBound = 1.0;
  localparam real RsqrtBound = 1.0;
  localparam real SqrtBound = 1.0;

  // CLOCK AND RESET
  logic clk;
  logic rst_n;
  int unsigned cycle;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  initial begin
    cycle = 0;
    rst_n = 1'b0;
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
  end

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WatchdogCycles) begin
      $fatal(1, "tb_fp_sweep: watchdog expired after %0d cycles", cycle);
    end
  end

  // UNITS
  fp32_t a, rcp_y, rsqrt_y, sqrt_y;

  dgs_fp32_rcp u_rcp (
      .clk_i (clk),
      .rst_ni(rst_n),
      .a_i   (a),
      .y_o   (rcp_y)
  );

  dgs_fp32_rsqrt u_rsqrt (
      .clk_i (clk),
      .rst_ni(rst_n),
      .a_i   (a),
      .y_o   (rsqrt_y)
  );

  dgs_fp32_sqrt u_sqrt (
      .clk_i (clk),
      .rst_ni(rst_n),
      .a_i   (a),
      .y_o   (sqrt_y)
  );

  // REFERENCE
  function automatic fp32_t operand(input int unsigned index);
    return {1'b0, 8'd127 + 8'(index >> 23), index[22:0]};
  endfunction

  // Normal binary32 to float64, exactly
  function automatic real to_real(input fp32_t f);
    return $bitstoreal({f[31], 11'(f[30:23]) + 11'd896, f[22:0], 29'd0});
  endfunction

  // Error in units of the last place of the exact result's binade
  function automatic real ulp_error(input fp32_t got, input real exact);
    logic [11:0] sign_exp;
    real ulp;
    real difference;
    sign_exp = 12'($realtobits(exact) >> 52);
    ulp = $bitstoreal({sign_exp - 12'd23, 52'd0});
    if (got[30:23] == 8'd0 || got[30:23] == 8'hff) begin
      return 1.0e9;
    end
    difference = to_real(got) - exact;
    return ((difference < 0.0) ? -difference : difference) / ulp;
  endfunction

  // SWEEP
  real rcp_worst, rsqrt_worst, sqrt_worst;
  int unsigned rcp_fail, rsqrt_fail, sqrt_fail;

  task automatic score(input string name, input fp32_t in, input fp32_t got, input real exact,
                       input real bound, inout real worst, inout int unsigned fails);
    real error;
    error = ulp_error(got, exact);
    if (error > worst) worst = error;
    if (error >= bound) begin
      fails++;
      if (fails <= 8) $display("tb_fp_sweep: %s(%h) = %h, off by %f ulp", name, in, got, error);
    end
  endtask

  initial begin : sweep
    fp32_t in;
    real   x;
    rcp_worst = 0.0;
    rsqrt_worst = 0.0;
    sqrt_worst = 0.0;
    rcp_fail = 0;
    rsqrt_fail = 0;
    sqrt_fail = 0;
    @(posedge rst_n);
    for (int unsigned t = 0; t < Inputs + MaxLat; t++) begin
      @(negedge clk);
      if (t >= FpRcpLat && t - FpRcpLat < Inputs) begin
        in = operand(t - FpRcpLat);
        score("rcp", in, rcp_y, 1.0 / to_real(in), RcpBound, rcp_worst, rcp_fail);
      end
      if (t >= FpRsqrtLat && t - FpRsqrtLat < Inputs) begin
        in = operand(t - FpRsqrtLat);
        score("rsqrt", in, rsqrt_y, 1.0 / $sqrt(to_real(in)), RsqrtBound, rsqrt_worst, rsqrt_fail);
      end
      if (t >= FpSqrtLat && t - FpSqrtLat < Inputs) begin
        in = operand(t - FpSqrtLat);
        x  = to_real(in);
        score("sqrt", in, sqrt_y, $sqrt(x), SqrtBound, sqrt_worst, sqrt_fail);
      end
      if (t < Inputs) a = operand(t);
    end
    $display("tb_fp_sweep: rcp worst %f ulp, %0d beyond %0.1f", rcp_worst, rcp_fail, RcpBound);
    $display("tb_fp_sweep: rsqrt worst %f ulp, %0d beyond %0.1f", rsqrt_worst, rsqrt_fail,
             RsqrtBound);
    $display("tb_fp_sweep: sqrt worst %f ulp, %0d beyond %0.1f", sqrt_worst, sqrt_fail, SqrtBound);
    $display("tb_fp_sweep: %0d passed, %0d failed", 3 * Inputs - rcp_fail - rsqrt_fail - sqrt_fail,
             rcp_fail + rsqrt_fail + sqrt_fail);
    if (rcp_fail + rsqrt_fail + sqrt_fail != 0) begin
      $fatal(1, "tb_fp_sweep: error bound exceeded");
    end
    $finish;
  end

endmodule

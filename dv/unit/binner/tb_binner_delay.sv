// Delay lines in flops and in RAMs against a queue model, with a random advance enable.
/* verilator lint_off BLKSEQ */
module tb_binner_delay;
  localparam int Lines = 4;
  localparam int MaxWidth = 2000;
  localparam int Widths[Lines] = '{300, 2000, 200, 16};
  localparam int Depths[Lines] = '{25, 3, 41, 8};
  localparam int Steps = 20000;

  logic clk;
  logic rst_n;
  logic en, valid_in;
  logic [MaxWidth-1:0] data_in;
  logic [Lines-1:0] valid_out;
  logic [Lines-1:0][MaxWidth-1:0] data_out;
  int errors = 0;
  int checked = 0;

  initial clk = 1'b0;
  always #1 clk = ~clk;

  // DESIGNS
  for (genvar i = 0; i < Lines; i++) begin : g_line
    logic [Widths[i]-1:0] q;

    dgs_binner_delay #(
        .Width(Widths[i]),
        .Depth(Depths[i])
    ) u_line (
        .clk_i  (clk),
        .rst_ni (rst_n),
        .en_i   (en),
        .valid_i(valid_in),
        .d_i    (data_in[Widths[i]-1:0]),
        .valid_o(valid_out[i]),
        .q_o    (q)
    );

    assign data_out[i] = MaxWidth'(q);
  end

  // MODEL: the words of every advance, newest first
  logic [MaxWidth-1:0] hist_data[$];
  bit hist_valid[$];

  initial begin
    rst_n = 1'b0;
    en = 1'b0;
    valid_in = 1'b0;
    data_in = '0;
    repeat (3) @(posedge clk);
    rst_n = 1'b1;
    for (int step = 0; step < Steps; step++) begin
      @(negedge clk);
      for (int i = 0; i < Lines; i++) begin
        bit expect_valid;
        expect_valid = (hist_valid.size() >= Depths[i]) ? hist_valid[Depths[i]-1] : 1'b0;
        if (valid_out[i] !== expect_valid) begin
          errors++;
          if (errors < 10)
            $display(
                "line %0d step %0d: valid %b, expected %b", i, step, valid_out[i], expect_valid
            );
        end else if (expect_valid) begin
          logic [MaxWidth-1:0] mask, expect_data;
          mask = (MaxWidth'(1) << Widths[i]) - 1;
          expect_data = hist_data[Depths[i]-1] & mask;
          checked++;
          if ((data_out[i] & mask) !== expect_data) begin
            errors++;
            if (errors < 10) $display("line %0d step %0d: data mismatch", i, step);
          end
        end
      end
      en = ($urandom % 4) != 0;
      valid_in = 1'($urandom % 2);
      for (int k = 0; k < MaxWidth; k += 32) data_in[k+:32] = $urandom;
      @(posedge clk);
      if (en) begin
        hist_data.push_front(data_in);
        hist_valid.push_front(valid_in);
        if (hist_data.size() > 64) begin
          void'(hist_data.pop_back());
          void'(hist_valid.pop_back());
        end
      end
    end
    $display("tb_binner_delay: %0d words checked on %0d lines, %0d errors", checked, Lines, errors);
    if (errors != 0 || checked == 0) $fatal(1, "tb_binner_delay FAILED");
    $finish;
  end

  // Watchdog
  initial begin
    #(4 * (Steps + 100));
    $fatal(1, "watchdog");
  end

endmodule

// Every RAM wrapper shape of the builds against a plain array model.
module tb_ram;
  // SHAPES
  // The design's shapes of every build, then shapes that reach the other
  // macros, word packing, a part-used last bank and the single-port flops
  typedef struct packed {
    bit single_port;
    int unsigned width;
    int unsigned depth;
  } shape_t;

  localparam int Shapes = 47;
  localparam shape_t Shape[Shapes] = '{
      '{0, 2, 128},
      '{0, 2, 256},
      '{0, 3, 128},
      '{0, 20, 2160},
      '{0, 40, 32},
      '{0, 49, 510},
      '{0, 40, 128},
      '{0, 60, 720},
      '{0, 62, 256},
      '{0, 62, 512},
      '{0, 64, 512},
      '{0, 64, 1024},
      '{0, 69, 540},
      '{0, 69, 1080},
      '{0, 109, 64},
      '{0, 117, 16},
      '{0, 117, 64},
      '{0, 161, 64},
      '{0, 225, 32},
      '{0, 226, 32},
      '{0, 232, 64},
      '{0, 256, 64},
      '{0, 256, 128},
      '{0, 256, 512},
      '{0, 256, 1024},
      '{0, 297, 32},
      '{0, 298, 32},
      '{0, 512, 96},
      '{0, 512, 128},
      '{0, 512, 256},
      '{0, 513, 32},
      '{0, 528, 32},
      '{0, 531, 256},
      '{0, 577, 32},
      '{0, 894, 32},
      '{0, 1536, 32},
      '{0, 2048, 128},
      '{1, 256, 256},
      '{1, 256, 512},
      '{1, 256, 1024},
      '{0, 10, 600},
      '{0, 46, 100},
      '{1, 39, 2048},
      '{1, 64, 100},
      '{1, 256, 64},
      '{1, 100, 300},
      '{1, 32, 64}
  };

  // Read data of the macro models on a read of the word being written, and of
  // a single-port macro during a write
`ifdef DGS_MACRO_X_DATA
  localparam string MacroModel = "unknown read data";
`elsif DGS_MACRO_NEW_DATA
  localparam string MacroModel = "new read data";
`else
  localparam string MacroModel = "old read data";
`endif

  logic clk;
  logic rst_n;
  logic [Shapes-1:0] done;
  int errors[Shapes];
  int checked[Shapes];

  initial clk = 1'b0;
  always #1 clk = ~clk;

  initial begin
    rst_n = 1'b0;
    repeat (3) @(posedge clk);
    rst_n = 1'b1;
  end

  for (genvar i = 0; i < Shapes; i++) begin : g_shape
    tb_ram_check #(
        .SinglePort(Shape[i].single_port),
        .Width     (Shape[i].width),
        .Depth     (Shape[i].depth),
        .Cycles    ((Shape[i].depth > 500) ? 6 * Shape[i].depth : 3000)
    ) u_check (
        .clk_i    (clk),
        .rst_ni   (rst_n),
        .done_o   (done[i]),
        .errors_o (errors[i]),
        .checked_o(checked[i])
    );
  end

  // RESULT
  initial begin
    int total_errors, total_checked;
    wait (&done);
    total_errors  = 0;
    total_checked = 0;
    for (int i = 0; i < Shapes; i++) begin
      if (checked[i] == 0) begin
        $display("shape %0d (%0d x %0d): no read checked", i, Shape[i].width, Shape[i].depth);
        total_errors++;
      end
      total_errors += errors[i];
      total_checked += checked[i];
    end
    $display("tb_ram: macros with %s, %0d reads checked on %0d shapes, %0d errors", MacroModel,
             total_checked, Shapes, total_errors);
    if (total_errors != 0) $fatal(1, "tb_ram FAILED");
    $finish;
  end

  // Watchdog
  initial begin
    #(2 * 6 * 2160 + 1000);
    $fatal(1, "tb_ram: watchdog");
  end

endmodule

// Testbench of one streaming merge stage against a sort of each pair of runs.
`timescale 1ns / 1ps

module tb_sorter_merge4;
  import dgs_pkg::*;

  parameter int unsigned Groups = 16;
  parameter int unsigned Tiles = 60;
  parameter bit BufferInRam = (2 * Groups * 4 * KeyW > dgs_ram_pkg::RamFlopBits);

  localparam int unsigned RunKeys = 4 * Groups;
  localparam longint unsigned Watchdog = 2_000_000;

  typedef logic [3:0][KeyW-1:0] group_t;
  typedef logic [KeyW-1:0] key_t;

  typedef struct {
    group_t group;
    logic   last;
  } beat_t;

  // DUT
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic in_valid = 1'b0, in_ready, in_last = 1'b0;
  group_t in_group = '0;
  logic out_valid, out_ready = 1'b0, out_last;
  group_t out_group;

  always #1 clk = ~clk;

  dgs_sorter_merge4 #(
      .Groups     (Groups),
      .BufferInRam(BufferInRam)
  ) u_dut (
      .clk_i      (clk),
      .rst_ni     (rst_n),
      .clear_i    (1'b0),
      .in_valid_i (in_valid),
      .in_ready_o (in_ready),
      .in_group_i (in_group),
      .in_last_i  (in_last),
      .out_valid_o(out_valid),
      .out_ready_i(out_ready),
      .out_group_o(out_group),
      .out_last_o (out_last)
  );

  // STIMULUS AND EXPECTED OUTPUT
  beat_t in_queue[$], expect_queue[$];
  int errors = 0;
  longint unsigned cycle = 0, out_count = 0, expect_total = 0;

  function automatic key_t draw_key(int unsigned mode);
    case (mode)
      0: return {$urandom, $urandom};
      1: return key_t'($urandom_range(0, 7));  // many equal keys
      default: return ($urandom_range(0, 3) == 0) ? '1 : key_t'($urandom_range(0, 1000));
    endcase
  endfunction

  // Runs of the tile are sorted alone for the input, and each pair is sorted whole for
  // the expected output
  task automatic add_tile(int unsigned groups, int unsigned mode);
    key_t keys[$], run[$], pair[$];
    int unsigned runs;
    for (int unsigned k = 0; k < 4 * groups; k++) keys.push_back(draw_key(mode));
    runs = (groups + Groups - 1) / Groups;

    for (int unsigned r = 0; r < runs; r++) begin
      run = {};
      for (int unsigned k = r * RunKeys; k < keys.size() && k < (r + 1) * RunKeys; k++) begin
        run.push_back(keys[k]);
      end
      run.sort();
      for (int unsigned g = 0; g < run.size() / 4; g++) begin
        beat_t beat;
        for (int j = 0; j < 4; j++) beat.group[j] = run[4*g+j];
        beat.last = (r == runs - 1) && (g == run.size() / 4 - 1);
        in_queue.push_back(beat);
      end
    end

    for (int unsigned p = 0; p < (runs + 1) / 2; p++) begin
      pair = {};
      for (
          int unsigned k = 2 * p * RunKeys; k < keys.size() && k < 2 * (p + 1) * RunKeys; k++
      ) begin
        pair.push_back(keys[k]);
      end
      pair.sort();
      for (int unsigned g = 0; g < pair.size() / 4; g++) begin
        beat_t beat;
        for (int j = 0; j < 4; j++) beat.group[j] = pair[4*g+j];
        beat.last = (p == (runs + 1) / 2 - 1) && (g == pair.size() / 4 - 1);
        expect_queue.push_back(beat);
      end
    end
    expect_total += groups;
  endtask

  // DRIVERS
  int unsigned in_percent = 100, out_percent = 100;
  longint unsigned in_stalls = 0, out_gaps = 0, first_out = 0, last_out = 0;
  logic measuring = 1'b0;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (rst_n) begin
      if (out_valid && out_ready) begin
        beat_t want;
        if (expect_queue.size() == 0) begin
          $error("output group %0d with none expected", out_count);
          errors++;
        end else begin
          want = expect_queue.pop_front();
          if (out_group !== want.group || out_last !== want.last) begin
            if (errors < 10) begin
              $error("output group %0d: got %h last %b, want %h last %b", out_count, out_group,
                     out_last, want.group, want.last);
            end
            errors++;
          end
        end
        out_count <= out_count + 1;
        if (first_out == 0) first_out <= cycle;
        last_out <= cycle;
      end
      if (measuring && in_valid && !in_ready) begin
        in_stalls <= in_stalls + 1;
        if (in_stalls < 5)
          $display("input stall at clock %0d, %0d groups left", cycle, in_queue.size());
      end
      if (measuring && !out_valid && first_out != 0 && expect_queue.size() != 0) begin
        out_gaps <= out_gaps + 1;
      end
    end
  end

  // Inputs change only after the clock edge, and a group offered is held until taken
  always @(posedge clk) begin
    logic taken;
    taken = in_valid && in_ready;
    #0.1;
    if (taken) void'(in_queue.pop_front());
    if (!in_valid || taken) begin
      if (in_queue.size() != 0 && ($urandom_range(1, 100) <= in_percent)) begin
        in_valid = 1'b1;
        in_group = in_queue[0].group;
        in_last  = in_queue[0].last;
      end else begin
        in_valid = 1'b0;
      end
    end
    out_ready = ($urandom_range(1, 100) <= out_percent);
  end

  task automatic wait_drained(string phase);
    longint unsigned start = cycle;
    while ((expect_queue.size() != 0 || in_queue.size() != 0) && (cycle - start < Watchdog)) begin
      @(posedge clk);
    end
    if (expect_queue.size() != 0 || in_queue.size() != 0) begin
      $error("%s: watchdog after %0d clocks, %0d groups still expected", phase, Watchdog,
             expect_queue.size());
      errors++;
    end
    repeat (20) @(posedge clk);
  endtask

  // PHASES
  initial begin
    repeat (4) @(posedge clk);
    rst_n = 1'b1;

    // Random tiles under random stalls on both sides
    in_percent = 80;
    out_percent = 70;
    for (int t = 0; t < Tiles; t++) add_tile($urandom_range(1, 300), $urandom_range(0, 2));
    wait_drained("stalls");

    // Short tiles around one and two runs, with lone and short last runs
    for (int t = 0; t < Tiles; t++) begin
      add_tile($urandom_range(1, 2 * Groups + 1), $urandom_range(0, 2));
    end
    wait_drained("short tiles");

    // Rate with no stall. The first tile has two runs, so the output runs as far behind the
    // input as any later tile needs, and no clock may then be lost on either side.
    in_percent  = 100;
    out_percent = 100;
    first_out   = 0;
    add_tile(300, 0);
    for (int t = 0; t < Tiles; t++) add_tile($urandom_range(1, 300), $urandom_range(0, 2));
    for (int t = 0; t < 4 * Tiles; t++) add_tile($urandom_range(1, 3), $urandom_range(0, 2));
    for (int t = 0; t < Tiles; t++) add_tile($urandom_range(1, 300), $urandom_range(0, 2));
    measuring = 1'b1;
    wait_drained("rate");
    measuring = 1'b0;

    $display("tb_sorter_merge4: Groups %0d, RAM %0d, %0d groups expected, %0d out, %0d errors",
             Groups, BufferInRam, expect_total, out_count, errors);
    $display("tb_sorter_merge4: rate phase %0d input stalls, %0d empty output clocks", in_stalls,
             out_gaps);
    if (out_count != expect_total) errors++;
    if (in_stalls != 0 || out_gaps != 0) begin
      $error("rate phase lost clocks");
      errors++;
    end
    if (errors != 0) $fatal(1, "tb_sorter_merge4 FAILED");
    $display("tb_sorter_merge4 PASSED");
    $finish;
  end

endmodule

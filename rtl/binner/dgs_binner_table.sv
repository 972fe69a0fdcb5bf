// Builds a band's tile table and the fill state of its tiles.
`include "dgs_assert.svh"

module dgs_binner_table
  import dgs_pkg::*;
#(
    parameter int unsigned CountW  = 20,
    parameter int unsigned KeyIdxW = 29
) (
    input  logic                      clk_i,
    input  logic                      rst_ni,
    input  logic                      clear_i,
    input  logic                      stop_i,
    input  logic                      start_i,
    input  logic                      view_i,
    input  tile_coord_t               first_row_i,
    input  logic        [       13:0] tiles_i,
    input  tile_coord_t               tiles_x_i,
    input  addr_t                     half_base_i,
    // counter reads
    output logic                      scan_valid_o,
    output logic                      scan_view_o,
    output tile_coord_t               scan_ty_o,
    output tile_coord_t               scan_tx_o,
    input  logic                      scan_valid_i,
    input  logic        [ CountW-1:0] scan_count_i,
    // tile state
    output logic                      init_valid_o,
    output tile_coord_t               init_ty_o,
    output tile_coord_t               init_tx_o,
    output logic        [KeyIdxW-1:0] init_base_o,
    output logic        [ CountW-1:0] init_count_o,
    output logic                      done_o,
    // writes
    output logic                      req_valid_o,
    input  logic                      req_ready_i,
    output wr_req_t                   req_o,
    output logic                      beat_valid_o,
    input  logic                      beat_ready_i,
    output wr_beat_t                  beat_o
);

  localparam int unsigned GroupEntries = 32;
  localparam int unsigned LineEntries = 8;

  // WALK
  logic walking_q;
  tile_coord_t ty_q, tx_q;
  logic [5:0] in_flight;
  logic [5:0] held_q;
  logic sending_q;
  logic can_issue;
  logic [13:0] issued_q;

  assign can_issue = walking_q && !sending_q && (held_q + in_flight < 6'(GroupEntries));
  assign scan_valid_o = can_issue;
  assign scan_view_o = view_i;
  assign scan_ty_o = ty_q;
  assign scan_tx_o = tx_q;

  // The scan answers two clocks later
  logic [1:0] tag_valid_q;
  tile_coord_t tag_ty_q[2], tag_tx_q[2];
  assign in_flight = 6'(tag_valid_q[0]) + 6'(tag_valid_q[1]);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      walking_q   <= 1'b0;
      tag_valid_q <= '0;
    end else if (clear_i) begin
      walking_q   <= 1'b0;
      tag_valid_q <= '0;
    end else begin
      tag_valid_q <= {tag_valid_q[0], can_issue};
      if (start_i) begin
        walking_q <= 1'b1;
        ty_q <= first_row_i;
        tx_q <= '0;
        issued_q <= '0;
      end else if (can_issue) begin
        issued_q <= issued_q + 1'b1;
        if (tx_q == tiles_x_i - 1'b1) begin
          tx_q <= '0;
          ty_q <= ty_q + 1'b1;
        end else begin
          tx_q <= tx_q + 1'b1;
        end
        if (issued_q == tiles_i - 1'b1) begin
          walking_q <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    tag_ty_q[0] <= ty_q;
    tag_tx_q[0] <= tx_q;
    tag_ty_q[1] <= tag_ty_q[0];
    tag_tx_q[1] <= tag_tx_q[0];
  end

  // OFFSETS, the table padded to 64 bytes and then the padded lists
  logic [31:0] table_bytes, running_q, offset;
  logic [13:0] received_q;
  assign table_bytes = (32'(tiles_i) + 32'd7) >> 3 << 6;
  assign offset = table_bytes + running_q;

  logic [63:0] entries_q[GroupEntries];
  // A band's table holds at most 2^14 entries, so its groups fit in GroupW bits
  localparam int unsigned GroupW = $bits(tiles_i) - $clog2(GroupEntries) + 1;
  logic [GroupW-1:0] group_q;  // 256-byte groups already written
  logic all_in;

  assign all_in = (received_q == tiles_i);
  assign init_valid_o = scan_valid_i && tag_valid_q[1];
  assign init_ty_o = tag_ty_q[1];
  assign init_tx_o = tag_tx_q[1];
  assign init_base_o = KeyIdxW'(offset >> 3);
  assign init_count_o = scan_count_i;

  // BURSTS of the gathered group: 4, 2 and 1 beats from the group start
  logic [2:0] beats_left_q, beat_next_q, burst_len, burst_sent_q, cur_len_q;
  logic [1:0] send_q;
  logic bursting_q;

  always_comb begin
    burst_len = 3'd1;
    if (beats_left_q[2]) burst_len = 3'd4;
    else if (beats_left_q[1]) burst_len = 3'd2;
  end

  assign req_valid_o = sending_q && !bursting_q && (beats_left_q != '0) && !stop_i;
  // The group's base address is a register, taken from a copy of the half
  // base, so that the request address adds only the beat offset and the
  // adder sees none of the half base's other loads. A group's first request
  // comes at least three clocks after its group count and the half base
  // settle.
  addr_t half_base_q, group_base_q;

  always_ff @(posedge clk_i) begin
    half_base_q  <= half_base_i;
    group_base_q <= half_base_q + (addr_t'(group_q) << 8);
  end

  assign req_o.addr = group_base_q + (addr_t'(beat_next_q) << 6);
  assign req_o.len = BurstLenW'(burst_len - 1'b1);
  assign beat_valid_o = bursting_q;
  always_comb begin
    for (int e = 0; e < LineEntries; e++) begin
      beat_o.data[e*64+:64] = entries_q[{send_q, 3'(e)}];
    end
    beat_o.strb = '1;
    beat_o.last = (burst_sent_q == cur_len_q - 1'b1);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      held_q <= '0;
      sending_q <= 1'b0;
      bursting_q <= 1'b0;
      received_q <= '0;
      running_q <= '0;
      group_q <= '0;
    end else if (clear_i) begin
      held_q <= '0;
      sending_q <= 1'b0;
      bursting_q <= 1'b0;
    end else if (start_i) begin
      held_q <= '0;
      sending_q <= 1'b0;
      bursting_q <= 1'b0;
      received_q <= '0;
      running_q <= '0;
      group_q <= '0;
    end else begin
      if (init_valid_o) begin
        held_q <= held_q + 1'b1;
        received_q <= received_q + 1'b1;
        running_q <= running_q + ((32'(init_count_o) + 32'd7) >> 3 << 6);
        if ((held_q == 6'(GroupEntries - 1)) || (received_q == tiles_i - 1'b1)) begin
          sending_q <= 1'b1;
          beats_left_q <= 3'((held_q + 6'd8) >> 3);
          beat_next_q <= '0;
          send_q <= '0;
        end
      end
      if (req_valid_o && req_ready_i) begin
        bursting_q <= 1'b1;
        burst_sent_q <= '0;
        cur_len_q <= burst_len;
        beats_left_q <= beats_left_q - burst_len;
        beat_next_q <= beat_next_q + burst_len;
      end
      if (beat_valid_o && beat_ready_i) begin
        send_q <= send_q + 1'b1;
        burst_sent_q <= burst_sent_q + 1'b1;
        if (beat_o.last) begin
          bursting_q <= 1'b0;
          if (beats_left_q == '0) begin
            sending_q <= 1'b0;
            held_q <= '0;
            group_q <= group_q + 1'b1;
          end
        end
      end
    end
  end

  // Entries past the band's last tile pad the table with zeros
  always_ff @(posedge clk_i) begin
    if (start_i) begin
      for (int e = 0; e < GroupEntries; e++) entries_q[e] <= '0;
    end else if (init_valid_o) begin
      entries_q[held_q[4:0]] <= {32'(init_count_o), offset};
    end else if (sending_q && (beats_left_q == '0) && beat_valid_o && beat_ready_i && beat_o.last) begin
      for (int e = 0; e < GroupEntries; e++) entries_q[e] <= '0;
    end
  end

  assign done_o = !walking_q && !sending_q && all_in && !start_i && (tag_valid_q == '0);

  `DGS_ASSERT(req_group_base,
              req_valid_o |-> (group_base_q == half_base_i + (addr_t'(group_q) << 8)), clk_i,
              rst_ni)
  `DGS_ASSERT(req_hold, (req_valid_o && !req_ready_i) |=> ((req_valid_o && $stable(req_o)
                        ) || stop_i || $past(clear_i)), clk_i, rst_ni)
  `DGS_ASSERT(beat_hold, (beat_valid_o && !beat_ready_i) |=> ((beat_valid_o && $stable(beat_o)
                         ) || $past(clear_i)), clk_i, rst_ni)
  `DGS_ASSERT_NEVER(count_lost, scan_valid_i && !tag_valid_q[1], clk_i, rst_ni)
  `DGS_ASSERT_NEVER(group_overrun, init_valid_o && sending_q, clk_i, rst_ni)

endmodule

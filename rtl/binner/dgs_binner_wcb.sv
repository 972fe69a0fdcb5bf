// One bank of the key write-combining buffer, with the tile fill state of its columns.
`include "dgs_assert.svh"

module dgs_binner_wcb
  import dgs_pkg::*;
#(
    parameter int unsigned Bank = 0,
    parameter int unsigned Banks = 16,
    localparam int unsigned BankW = $clog2(Banks),
    localparam int unsigned ColW = TileCoordW - BankW,
    parameter int unsigned CountW = 20,
    parameter int unsigned KeyIdxW = 29,
    parameter int unsigned Sets = 16  // a power of two, at most the bank's tiles
) (
    input  logic                      clk_i,
    input  logic                      rst_ni,
    input  logic                      clear_i,
    input  logic                      stop_i,
    input  addr_t                     half_base_i,
    // tile state set-up
    input  logic                      init_valid_i,
    input  tile_coord_t               init_ty_i,
    input  logic        [   ColW-1:0] init_col_i,         // tx / Banks
    input  logic        [KeyIdxW-1:0] init_base_i,
    input  logic        [ CountW-1:0] init_count_i,
    // keys
    input  logic                      in_valid_i,
    output logic                      in_ready_o,
    input  tile_coord_t               in_ty_i,
    input  logic        [   ColW-1:0] in_col_i,
    input  logic        [   KeyW-1:0] in_key_i,
    output logic                      key_taken_o,
    output logic                      err_over_o,
    // band end
    input  logic                      flush_all_i,
    output logic                      flush_done_o,
    input  logic                      check_start_i,
    input  tile_coord_t               check_first_row_i,
    input  tile_coord_t               check_rows_i,
    input  tile_coord_t               tiles_x_i,
    output logic                      check_done_o,
    output logic                      check_bad_o,
    output logic                      busy_o,
    // writes
    output logic                      req_valid_o,
    input  logic                      req_ready_i,
    output wr_req_t                   req_o,
    output logic                      beat_valid_o,
    input  logic                      beat_ready_i,
    output wr_beat_t                  beat_o
);

  localparam int unsigned SetW = $clog2(Sets);
  localparam int unsigned SlotKeys = 32;
  localparam int unsigned PosW = $clog2(SlotKeys);
  localparam int unsigned BlockW = KeyIdxW - PosW;
  localparam int unsigned ColsPerBank = (MaxTilesDim + Banks - 1) / Banks;
  localparam int unsigned LastCol = ColsPerBank - 1;
  localparam int unsigned LastColTiles = MaxTilesDim - LastCol * Banks;  // tx of the last column
  localparam int unsigned Periods = (MaxTilesDim + Banks - 1) / Banks;
  localparam int unsigned StateDepth = LastCol * MaxTilesDim + LastColTiles * Periods;
  localparam int unsigned StateAddrW = $clog2(StateDepth);
  localparam int unsigned RankW = $clog2(Banks + 1);
  localparam int unsigned KeyDepth = Sets * SlotKeys;  // per RAM: two buffers, half the positions
  localparam int unsigned KeyAddrW = $clog2(KeyDepth);
  localparam int unsigned QueueDepth = 8;
  localparam int unsigned LineKeys = 8;

  // Next key position and keys still to come, so that a state fits one macro word
  typedef struct packed {
    logic [KeyIdxW-1:0] next;
    logic [CountW-1:0]  left;
  } state_t;

  typedef struct packed {
    logic                valid;
    logic [BlockW-1:0]   block;
    logic [PosW-1:0]     lo;
    logic [PosW-1:0]     hi;
    logic [SlotKeys-1:0] written;  // positions holding a key
    logic                buffer;
  } slot_t;

  // The mask leads, so the fields below it keep their bit positions
  typedef struct packed {
    logic [SlotKeys-1:0] written;
    logic [BlockW-1:0]   block;
    logic [PosW-1:0]     lo;
    logic [PosW-1:0]     hi;
    logic                buffer;
    logic [SetW-1:0]     set;
  } flush_t;

  // STATE ADDRESS
  // Columns below the last are kept row by row. The last column has a tile in
  // this bank only where (Bank - 3 ty) mod 16 < 10, which holds for ten rows of
  // every sixteen, so those tiles are packed after the others by their rank in
  // the sixteen-row period. The bank's 506 or 507 tiles then take 510 words.
  typedef logic [Banks-1:0][RankW-1:0] rank_table_t;

  function automatic rank_table_t last_col_ranks();
    rank_table_t ranks;
    int unsigned rank;
    rank = 0;
    for (int unsigned row = 0; row < Banks; row++) begin
      ranks[row] = RankW'(rank);
      if ((Bank + 3 * Banks - 3 * row) % Banks < LastColTiles) rank++;
    end
    return ranks;
  endfunction

  localparam rank_table_t LastColRank = last_col_ranks();

  function automatic logic [StateAddrW-1:0] state_addr(input tile_coord_t ty,
                                                       input logic [ColW-1:0] col);
    logic [StateAddrW-1:0] period;
    period = StateAddrW'(ty >> BankW);
    if (col == ColW'(LastCol)) begin
      return StateAddrW'(LastCol * MaxTilesDim) + period * StateAddrW'(LastColTiles) +
          StateAddrW'(LastColRank[ty[BankW-1:0]]);
    end
    return StateAddrW'(ty) * StateAddrW'(LastCol) + StateAddrW'(col);
  endfunction

  // Tile rows take the low index bits, so a window of Sets rows and Banks columns never aliases
  function automatic logic [SetW-1:0] set_of(input tile_coord_t ty, input logic [ColW-1:0] col);
    return SetW'({col, ty});
  endfunction

  // TILE STATE
  logic en;
  logic state_re, state_we;
  logic [StateAddrW-1:0] state_raddr, state_waddr;
  state_t state_wdata, state_rdata;

  dgs_ram_1r1w #(
      .Width($bits(state_t)),
      .Depth(StateDepth)
  ) u_state (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .we_i   (state_we),
      .waddr_i(state_waddr),
      .wdata_i(state_wdata),
      .re_i   (state_re),
      .raddr_i(state_raddr),
      .rdata_o(state_rdata)
  );

  // S1: fill state of the key's tile, read; the read data is registered on the way to S2
  logic s1_valid_q, s1r_valid_q;
  logic [StateAddrW-1:0] s1_addr_q, s1r_addr_q;
  logic [SetW-1:0] s1_set_q, s1r_set_q;
  logic [KeyW-1:0] s1_key_q, s1r_key_q;
  state_t s1r_rd_q;
  logic [1:0] fwd_valid_q;  // last state write, the one before
  logic [1:0][StateAddrW-1:0] fwd_addr_q;
  state_t [1:0] fwd_q;
  state_t s1_state, s1_next;
  logic s1_over;

  logic check_active_q;
  logic [StateAddrW-1:0] check_addr;

  assign in_ready_o = en && !check_active_q;
  assign state_re = (in_valid_i && in_ready_o) || check_active_q;
  assign state_raddr = check_active_q ? check_addr : state_addr(in_ty_i, in_col_i);

  // The reads of the next two keys miss a state write, so the last two writes are forwarded
  always_comb begin
    s1_state = s1r_rd_q;
    if (fwd_valid_q[1] && fwd_addr_q[1] == s1r_addr_q) s1_state = fwd_q[1];
    if (fwd_valid_q[0] && fwd_addr_q[0] == s1r_addr_q) s1_state = fwd_q[0];
  end
  assign s1_over = (s1_state.left == '0);
  always_comb begin
    s1_next.next = s1_state.next + 1'b1;
    s1_next.left = s1_state.left - 1'b1;
  end

  logic state_update;
  assign state_update = s1r_valid_q && en && !s1_over;

  always_comb begin
    state_we = 1'b0;
    state_waddr = s1r_addr_q;
    state_wdata = s1_next;
    if (init_valid_i) begin
      state_we = 1'b1;
      state_waddr = state_addr(init_ty_i, init_col_i);
      state_wdata = '{next: init_base_i, left: init_count_i};
    end else if (state_update) begin
      state_we = 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s1_valid_q  <= 1'b0;
      s1r_valid_q <= 1'b0;
      fwd_valid_q <= '0;
    end else if (clear_i) begin
      s1_valid_q  <= 1'b0;
      s1r_valid_q <= 1'b0;
      fwd_valid_q <= '0;
    end else begin
      if (en) begin
        s1_valid_q  <= in_valid_i && in_ready_o;
        s1r_valid_q <= s1_valid_q;
      end
      if (init_valid_i) begin
        fwd_valid_q <= '0;
      end else if (state_update) begin
        fwd_valid_q <= {fwd_valid_q[0], 1'b1};
      end
    end
  end

  // The read port is idle while the pipeline stalls, so the read data holds until taken
  always_ff @(posedge clk_i) begin
    if (en && in_valid_i && in_ready_o) begin
      s1_addr_q <= state_addr(in_ty_i, in_col_i);
      s1_set_q  <= set_of(in_ty_i, in_col_i);
      s1_key_q  <= in_key_i;
    end
    if (en) begin
      s1r_addr_q <= s1_addr_q;
      s1r_set_q  <= s1_set_q;
      s1r_key_q  <= s1_key_q;
      s1r_rd_q   <= state_rdata;
    end
    if (state_update && !init_valid_i) begin
      fwd_addr_q <= {fwd_addr_q[0], s1r_addr_q};
      fwd_q <= {fwd_q[0], s1_next};
    end
  end

  assign err_over_o = s1r_valid_q && en && s1_over;

  // S2: slot of the key's set
  logic s2_valid_q;
  logic [KeyIdxW-1:0] s2_pos_q;
  logic [SetW-1:0] s2_set_q;
  logic [KeyW-1:0] s2_key_q;
  logic s2_last_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s2_valid_q <= 1'b0;
    end else if (clear_i) begin
      s2_valid_q <= 1'b0;
    end else if (en) begin
      s2_valid_q <= s1r_valid_q && !s1_over;
    end
  end

  always_ff @(posedge clk_i) begin
    if (en) begin
      s2_pos_q  <= s1_state.next;
      s2_set_q  <= s1r_set_q;
      s2_key_q  <= s1r_key_q;
      s2_last_q <= (s1_state.left == CountW'(1));
    end
  end

  slot_t slot_q[Sets];
  logic [Sets-1:0][1:0] pend_q;
  slot_t cur;
  logic [BlockW-1:0] s2_block;
  logic [PosW-1:0] s2_offset, merged_lo, merged_hi;
  logic [SlotKeys-1:0] s2_bit, merged_written;
  logic hit, evict, full, stall, take_key;
  logic new_buffer, use_buffer;
  logic queue_ready, queue_push;
  flush_t queue_in;
  logic [$clog2(QueueDepth+1)-1:0] queue_count;

  assign cur = slot_q[s2_set_q];
  assign s2_block = s2_pos_q[KeyIdxW-1:PosW];
  assign s2_offset = s2_pos_q[PosW-1:0];
  assign s2_bit = SlotKeys'(1) << s2_offset;
  assign hit = cur.valid && (cur.block == s2_block);
  assign evict = s2_valid_q && cur.valid && !hit;
  assign new_buffer = cur.valid ? !cur.buffer : pend_q[s2_set_q][0];
  assign use_buffer = hit ? cur.buffer : new_buffer;
  assign full = (s2_offset == PosW'(SlotKeys - 1)) || s2_last_q;

  // A slot can hold the keys of several tiles of its set whose lists share the block, and they
  // arrive in any order. The range therefore only widens and the mask marks the keys written,
  // because the lines between two lists may belong to other banks' tiles.
  assign merged_lo = (hit && cur.lo < s2_offset) ? cur.lo : s2_offset;
  assign merged_hi = (hit && cur.hi > s2_offset) ? cur.hi : s2_offset;
  assign merged_written = (hit ? cur.written : '0) | s2_bit;

  // An eviction takes its own clock and the key retries as a plain install
  assign stall = s2_valid_q && (evict ? !queue_ready :
      ((!hit && pend_q[s2_set_q][new_buffer]) || (full && !queue_ready)));
  assign take_key = s2_valid_q && !evict && !stall;
  assign en = !(s2_valid_q && (stall || evict));
  assign key_taken_o = take_key;

  // BAND-END SWEEP of the slots
  logic sweep_q;
  logic [SetW:0] sweep_set_q;
  logic sweep_push;
  slot_t sweep_slot;
  assign sweep_slot = slot_q[sweep_set_q[SetW-1:0]];
  assign sweep_push = sweep_q && !s2_valid_q && sweep_slot.valid && queue_ready;

  always_comb begin
    queue_push = 1'b0;
    queue_in = '{
        written: cur.written,
        block: cur.block,
        lo: cur.lo,
        hi: cur.hi,
        buffer: cur.buffer,
        set: s2_set_q
    };
    if (evict && queue_ready) begin
      queue_push = 1'b1;
    end else if (take_key && full) begin
      queue_push = 1'b1;
      queue_in = '{
          written: merged_written,
          block: s2_block,
          lo: merged_lo,
          hi: merged_hi,
          buffer: use_buffer,
          set: s2_set_q
      };
    end else if (sweep_push) begin
      queue_push = 1'b1;
      queue_in = '{
          written: sweep_slot.written,
          block: sweep_slot.block,
          lo: sweep_slot.lo,
          hi: sweep_slot.hi,
          buffer: sweep_slot.buffer,
          set: sweep_set_q[SetW-1:0]
      };
    end
  end

  // Flush engine frees a buffer
  logic free_valid;
  logic [SetW-1:0] free_set;
  logic free_buffer;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int i = 0; i < Sets; i++) slot_q[i].valid <= 1'b0;
      pend_q <= '0;
      sweep_q <= 1'b0;
      sweep_set_q <= '0;
    end else if (clear_i) begin
      for (int i = 0; i < Sets; i++) slot_q[i].valid <= 1'b0;
      pend_q  <= '0;
      sweep_q <= 1'b0;
    end else begin
      if (free_valid) begin
        pend_q[free_set][free_buffer] <= 1'b0;
      end
      if (evict && queue_ready) begin
        slot_q[s2_set_q].valid <= 1'b0;
        pend_q[s2_set_q][cur.buffer] <= 1'b1;
      end else if (take_key) begin
        if (full) begin
          slot_q[s2_set_q].valid <= 1'b0;
          pend_q[s2_set_q][use_buffer] <= 1'b1;
        end else begin
          slot_q[s2_set_q] <= '{
              valid: 1'b1,
              block: s2_block,
              lo: merged_lo,
              hi: merged_hi,
              written: merged_written,
              buffer: use_buffer
          };
        end
      end
      if (flush_all_i) begin
        sweep_q <= 1'b1;
        sweep_set_q <= '0;
      end else if (sweep_q && !s2_valid_q && (!sweep_slot.valid || queue_ready)) begin
        if (sweep_slot.valid) begin
          slot_q[sweep_set_q[SetW-1:0]].valid <= 1'b0;
          pend_q[sweep_set_q[SetW-1:0]][sweep_slot.buffer] <= 1'b1;
        end
        sweep_set_q <= sweep_set_q + 1'b1;
        if (sweep_set_q == (SetW + 1)'(Sets - 1)) begin
          sweep_q <= 1'b0;
        end
      end
    end
  end

  // KEY STORE, two buffers per set so a flush can drain while the set refills.
  // Even and odd positions sit in separate RAMs so a flush reads two keys per clock.
  logic key_re;
  logic [KeyAddrW-1:0] key_raddr;
  logic [1:0][KeyW-1:0] key_rdata;

  for (genvar h = 0; h < 2; h++) begin : g_keys
    dgs_ram_1r1w #(
        .Width(KeyW),
        .Depth(KeyDepth)
    ) u_keys (
        .clk_i  (clk_i),
        .rst_ni (rst_ni),
        .we_i   (take_key && (s2_pos_q[0] == 1'(h))),
        .waddr_i({use_buffer, s2_set_q, s2_pos_q[PosW-1:1]}),
        .wdata_i(s2_key_q),
        .re_i   (key_re),
        .raddr_i(key_raddr),
        .rdata_o(key_rdata[h])
    );
  end

  // FLUSH QUEUE
  logic job_valid, job_pop;
  flush_t job;

  dgs_fifo #(
      .Width($bits(flush_t)),
      .Depth(QueueDepth)
  ) u_queue (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (clear_i),
      .in_valid_i (queue_push),
      .in_ready_o (queue_ready),
      .in_data_i  (queue_in),
      .out_valid_o(job_valid),
      .out_ready_i(job_pop),
      .out_data_o (job),
      .count_o    (queue_count)
  );

  // FLUSH ENGINE: read the touched lines, then send one 4-beat burst
  typedef enum logic [1:0] {
    FlushIdle,
    FlushRead,
    FlushReq,
    FlushSend
  } flush_state_e;

  flush_state_e fstate_q;
  logic req_sent_q;
  addr_t req_addr_q;
  logic [PosW-1:0] rd_pos_q;
  logic rd_valid_q;
  logic [PosW-2:0] rd_pos_d1_q;
  logic [3:0][LineKeys-1:0][KeyW-1:0] line_data_q;
  logic [1:0] send_q;
  logic [1:0] first_line, end_line, line_lo, line_hi;

  // Smallest aligned burst of 1, 2 or 4 lines that holds the touched lines
  assign line_lo = job.lo[PosW-1:3];
  assign line_hi = job.hi[PosW-1:3];
  always_comb begin
    if (line_lo == line_hi) begin
      first_line = line_lo;
      end_line   = line_lo;
    end else if (line_lo[1] == line_hi[1]) begin
      first_line = {line_lo[1], 1'b0};
      end_line   = {line_lo[1], 1'b1};
    end else begin
      first_line = 2'd0;
      end_line   = 2'd3;
    end
  end
  logic [PosW-2:0] last_pair;

  assign last_pair = {job.hi[PosW-1:3], 2'b11};
  assign key_re = (fstate_q == FlushRead);
  assign key_raddr = {job.buffer, job.set, rd_pos_q[PosW-1:1]};
  assign job_pop = (fstate_q == FlushSend) && beat_valid_o && beat_ready_i && (send_q == end_line);
  assign free_valid = (fstate_q == FlushReq) && !rd_valid_q && !req_sent_q;
  assign free_set = job.set;
  assign free_buffer = job.buffer;


  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fstate_q <= FlushIdle;
      rd_valid_q <= 1'b0;
      send_q <= '0;
      req_sent_q <= 1'b0;
    end else if (clear_i) begin
      fstate_q <= FlushIdle;
      rd_valid_q <= 1'b0;
      send_q <= '0;
      req_sent_q <= 1'b0;
    end else begin
      rd_valid_q <= key_re;
      unique case (fstate_q)
        FlushIdle: begin
          if (job_valid) begin
            fstate_q   <= FlushRead;
            rd_pos_q   <= {job.lo[PosW-1:3], 3'b000};
            req_sent_q <= 1'b0;
          end
        end
        FlushRead: begin
          rd_pos_q <= rd_pos_q + PosW'(2);
          if (rd_pos_q[PosW-1:1] == last_pair) begin
            fstate_q <= FlushReq;
          end
          req_addr_q <= half_base_i + (addr_t'(job.block) << 8) + (addr_t'(first_line) << 6);
        end
        FlushReq: begin
          if (free_valid) begin
            req_sent_q <= 1'b1;
          end
          if (req_valid_o && req_ready_i) begin
            fstate_q <= FlushSend;
            send_q   <= first_line;
          end
        end
        FlushSend: begin
          if (beat_valid_o && beat_ready_i) begin
            send_q <= send_q + 1'b1;
            if (send_q == end_line) begin
              fstate_q <= FlushIdle;
            end
          end
        end
        default: fstate_q <= FlushIdle;
      endcase
    end
  end

  always_ff @(posedge clk_i) begin
    if (key_re) begin
      rd_pos_d1_q <= rd_pos_q[PosW-1:1];
    end
    if (rd_valid_q) begin
      line_data_q[rd_pos_d1_q[PosW-2:2]][{rd_pos_d1_q[1:0], 1'b0}] <= key_rdata[0];
      line_data_q[rd_pos_d1_q[PosW-2:2]][{rd_pos_d1_q[1:0], 1'b1}] <= key_rdata[1];
    end
  end

  assign req_valid_o = (fstate_q == FlushReq) && req_sent_q && !stop_i;
  assign req_o.addr  = req_addr_q;
  assign req_o.len   = BurstLenW'(end_line - first_line);

  // Strobes cover the keys written into the slot only
  always_comb begin
    beat_o.data = line_data_q[send_q];
    beat_o.last = (send_q == end_line);
    for (int k = 0; k < LineKeys; k++) begin
      beat_o.strb[k*KeyBytes+:KeyBytes] = job.written[{send_q, 3'(k)}] ? '1 : '0;
    end
  end
  assign beat_valid_o = (fstate_q == FlushSend);

  assign flush_done_o = !sweep_q && !flush_all_i && !job_valid && (fstate_q == FlushIdle) &&
      !s1_valid_q && !s1r_valid_q && !s2_valid_q;

  // COUNT CHECK of the band's tiles in this bank
  tile_coord_t check_row_q, check_col_q;
  logic check_rd_q;
  tile_coord_t check_tx_d1_q;
  logic check_bad_q;
  tile_coord_t check_cols;
  tile_coord_t check_tx;
  assign check_cols = (tiles_x_i + tile_coord_t'(Banks - 1)) >> BankW;
  assign check_addr = state_addr(check_row_q, check_col_q[ColW-1:0]);
  assign check_tx = {
    check_col_q[ColW-1:0], BankW'(BankW'(Bank) - BankW'(check_row_q + (check_row_q << 1)))
  };

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      check_active_q <= 1'b0;
      check_rd_q <= 1'b0;
      check_bad_q <= 1'b0;
    end else if (clear_i) begin
      check_active_q <= 1'b0;
      check_rd_q <= 1'b0;
      check_bad_q <= 1'b0;
    end else begin
      check_rd_q <= check_active_q;
      if (check_start_i) begin
        check_active_q <= 1'b1;
        check_row_q <= check_first_row_i;
        check_col_q <= '0;
        check_bad_q <= 1'b0;
      end else if (check_active_q) begin
        if (check_col_q == check_cols - 1'b1) begin
          check_col_q <= '0;
          check_row_q <= check_row_q + 1'b1;
          if (check_row_q == check_first_row_i + check_rows_i - 1'b1) begin
            check_active_q <= 1'b0;
          end
        end else begin
          check_col_q <= check_col_q + 1'b1;
        end
      end
      if (check_rd_q && (check_tx_d1_q < tiles_x_i) && (state_rdata.left != '0)) begin
        check_bad_q <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    check_tx_d1_q <= check_tx;
  end

  assign check_done_o = !check_active_q && !check_rd_q && !check_start_i;
  assign busy_o = s1_valid_q || s1r_valid_q || s2_valid_q;
  assign check_bad_o = check_bad_q;

  `DGS_ASSERT(req_hold, (req_valid_o && !req_ready_i) |=> ((req_valid_o && $stable(req_o)
                        ) || stop_i || $past(clear_i)), clk_i, rst_ni)
  `DGS_ASSERT(beat_hold, (beat_valid_o && !beat_ready_i) |=> ((beat_valid_o && $stable(beat_o)
                         ) || $past(clear_i)), clk_i, rst_ni)
  `DGS_ASSERT_NEVER(init_during_keys, init_valid_i && (s1_valid_q || s1r_valid_q || s2_valid_q),
                    clk_i, rst_ni)
  `DGS_ASSERT_NEVER(queue_overflow, queue_push && !queue_ready, clk_i, rst_ni)
  `DGS_ASSERT_NEVER(write_into_pending, take_key && pend_q[s2_set_q][use_buffer], clk_i, rst_ni)
  `DGS_ASSERT_NEVER(key_written_twice, take_key && hit && ((cur.written & s2_bit) != '0), clk_i,
                    rst_ni)
  `DGS_ASSERT_NEVER(flush_without_keys, queue_push && (queue_in.written == '0), clk_i, rst_ni)
  `DGS_ASSERT_NEVER(queue_count_range, queue_count > ($clog2(QueueDepth + 1))'(QueueDepth), clk_i,
                    rst_ni)

`ifndef SYNTHESIS
  // Slot range and mask: the ends hold keys, nothing lies outside, and a hit never narrows them
  for (genvar set = 0; set < Sets; set++) begin : g_slot_checks
    logic [SlotKeys-1:0] outside;
    logic [PosW-1:0] lo_q, hi_q;
    logic [SlotKeys-1:0] written_q;
    logic widened;

    always_comb begin
      for (int k = 0; k < SlotKeys; k++) begin
        outside[k] = (PosW'(k) < slot_q[set].lo) || (PosW'(k) > slot_q[set].hi);
      end
    end

    always_ff @(posedge clk_i) begin
      lo_q <= slot_q[set].lo;
      hi_q <= slot_q[set].hi;
      written_q <= slot_q[set].written;
    end

    assign widened = slot_q[set].lo <= lo_q && slot_q[set].hi >= hi_q &&
        (slot_q[set].written & written_q) == written_q;

    `DGS_ASSERT(slot_ends_written,
                !slot_q[set].valid || (slot_q[set].written[slot_q[set].lo] &&
                slot_q[set].written[slot_q[set].hi]),
                clk_i, rst_ni)
    `DGS_ASSERT_NEVER(slot_written_outside,
                      slot_q[set].valid && ((slot_q[set].written & outside) != '0), clk_i, rst_ni)
    `DGS_ASSERT(slot_range_grows, (take_key && hit && !full && s2_set_q == SetW'(set)) |=> widened,
                clk_i, rst_ni)
  end
`endif

endmodule

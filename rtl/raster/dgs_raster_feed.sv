// Feed of one lane row: broadcast copy of the slot, then the polynomial rebased to the row.
`include "dgs_assert.svh"

module dgs_raster_feed
  import dgs_pkg::*;
  import dgs_raster_pkg::*;
#(
    parameter int unsigned Row = 0  // first pixel row of the lane row
) (
    input  logic                      clk_i,
    input  logic                      rst_ni,
    input  logic                      flush_i,        // from the shell's flush register
    input  coef_t                     coef_i,         // pixel group rebased
    input  qword_t                    k2_i,
    input  logic      [   ShiftW-1:0] shift_i,
    input  logic                      in_range_i,
    input  logic      [UFloat19W-1:0] opacity_i,
    input  fp32_t     [          3:0] color_i,
    input  ctl_t                      ctl_i,
    input  fp32_t                     alpha_cap_i,
    input  fp32_t                     alpha_min_i,
    input  fp32_t                     t_term_i,
    input  logic                      shift_trans_i,
    input  logic                      shift_sum_i,
    output logic                      flush_o,
    output row_coef_t                 coef_o,
    output qword_t                    k2_o,
    output logic      [   ShiftW-1:0] shift_o,
    output logic                      in_range_o,
    output logic      [UFloat19W-1:0] opacity_o,
    output fp32_t     [          3:0] color_o,
    output ctl_t                      ctl_o,
    output fp32_t                     alpha_cap_o,
    output fp32_t                     alpha_min_o,
    output fp32_t                     t_term_o,
    output logic                      shift_trans_o,
    output logic                      shift_sum_o
);

  localparam qword_t RowOff = qword_t'(Row);
  localparam qword_t RowSq = qword_t'(Row * Row);

  // A sum of two words as a carry select: the low half, and the high half for
  // either carry, side by side, so that no carry runs the whole word in one
  // clock. Synthesis built the whole-word sums of the rebase as ripple
  // adders, which the feed's long strip in the array's layout stretched past
  // the clock.
  localparam int unsigned LoW = QW / 2;
  localparam int unsigned HiW = QW - LoW;

  function automatic qword_t select_sum(input qword_t a, input qword_t b);
    logic [LoW:0] lo;
    logic [HiW-1:0] hi_carry, hi_plain;
    lo       = {1'b0, a[LoW-1:0]} + {1'b0, b[LoW-1:0]};
    hi_plain = a[QW-1:LoW] + b[QW-1:LoW];
    hi_carry = a[QW-1:LoW] + b[QW-1:LoW] + 1'b1;
    return {lo[LoW] ? hi_carry : hi_plain, lo[LoW-1:0]};
  endfunction

  // Splat fields and job fields, passed as one word
  typedef struct packed {
    qword_t               k2;
    logic [ShiftW-1:0]    shift;
    logic                 in_range;
    logic [UFloat19W-1:0] opacity;
    fp32_t [3:0]          color;
    fp32_t                alpha_cap;
    fp32_t                alpha_min;
    fp32_t                t_term;
  } fields_t;

  // Slot control, drain shifts and flush
  typedef struct packed {
    logic flush;
    ctl_t ctl;
    logic shift_trans;
    logic shift_sum;
  } events_t;

  fields_t fields_in;

  assign fields_in = '{
          k2: k2_i,
          shift: shift_i,
          in_range: in_range_i,
          opacity: opacity_i,
          color: color_i,
          alpha_cap: alpha_cap_i,
          alpha_min: alpha_min_i,
          t_term: t_term_i
      };

  // FLUSH COPY
  // Each feed keeps its own copy of the shell's flush register, and a flush
  // clears only the slot flags that the rows act on, so that no flush net
  // drives more than a few loads.
  logic flush_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      flush_q <= 1'b0;
    end else begin
      flush_q <= flush_i;
    end
  end

  // BROADCAST COPY
  coef_t   coef_b_q;
  fields_t fields_b_q;
  events_t events_b_q;

  always_ff @(posedge clk_i) begin
    coef_b_q   <= coef_i;
    fields_b_q <= fields_in;
  end

  events_t events_in;

  always_comb begin
    events_in = '{
        flush: flush_q,
        ctl: ctl_i,
        shift_trans: shift_trans_i && !flush_q,
        shift_sum: shift_sum_i && !flush_q
    };
    events_in.ctl.live = ctl_i.live && !flush_q;
    events_in.ctl.item = ctl_i.item && !flush_q;
    events_in.ctl.first = ctl_i.first && !flush_q;
    events_in.ctl.second = ctl_i.second && !flush_q;
    events_in.ctl.marker = ctl_i.marker && !flush_q;
    events_in.ctl.capture = ctl_i.capture && !flush_q;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      events_b_q <= '0;
    end else begin
      events_b_q <= events_in;
    end
  end

  // ROW REBASE
  // Shifting the polynomial down by whole rows is exact in wrapping arithmetic,
  // so every row and every build evaluates the same q. The constant products
  // take a register of their own, and their sum two more, so that no clock
  // holds a product together with a 44-bit add.
  typedef struct packed {
    qword_t c00;
    qword_t c01r;   // c01*r
    qword_t c02r2;  // c02*r^2
    qword_t c10;
    qword_t c11r;   // c11*r
    qword_t c20;
  } products_t;

  typedef struct packed {
    qword_t c00;    // c00 + c01*r
    qword_t c02r2;
    qword_t c10;
    qword_t c20;
  } partial_t;

  products_t prod_q;
  partial_t  part_q;
  row_coef_t coef_r_q;
  fields_t fields_m_q, fields_p_q, fields_r_q;
  events_t events_m_q, events_p_q, events_r_q;

  always_ff @(posedge clk_i) begin
    prod_q.c00   <= coef_b_q.c00;
    prod_q.c01r  <= coef_b_q.c01 * RowOff;
    prod_q.c02r2 <= coef_b_q.c02 * RowSq;
    prod_q.c10   <= coef_b_q.c10;
    prod_q.c11r  <= coef_b_q.c11 * RowOff;
    prod_q.c20   <= coef_b_q.c20;
    fields_m_q   <= fields_b_q;

    part_q.c00   <= select_sum(prod_q.c00, prod_q.c01r);
    part_q.c02r2 <= prod_q.c02r2;
    part_q.c10   <= select_sum(prod_q.c10, prod_q.c11r);
    part_q.c20   <= prod_q.c20;
    fields_p_q   <= fields_m_q;

    coef_r_q.c00 <= select_sum(part_q.c00, part_q.c02r2);
    coef_r_q.c10 <= part_q.c10;
    coef_r_q.c20 <= part_q.c20;
    fields_r_q   <= fields_p_q;
  end

  // A flushed broadcast copy already holds no slot and no shift
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      events_m_q <= '0;
      events_p_q <= '0;
      events_r_q <= '0;
    end else begin
      events_m_q <= events_b_q;
      events_p_q <= events_m_q;
      events_r_q <= events_p_q;
    end
  end

  assign flush_o       = events_r_q.flush;
  assign coef_o        = coef_r_q;
  assign k2_o          = fields_r_q.k2;
  assign shift_o       = fields_r_q.shift;
  assign in_range_o    = fields_r_q.in_range;
  assign opacity_o     = fields_r_q.opacity;
  assign color_o       = fields_r_q.color;
  assign ctl_o         = events_r_q.ctl;
  assign alpha_cap_o   = fields_r_q.alpha_cap;
  assign alpha_min_o   = fields_r_q.alpha_min;
  assign t_term_o      = fields_r_q.t_term;
  assign shift_trans_o = events_r_q.shift_trans;
  assign shift_sum_o   = events_r_q.shift_sum;

  // ASSERTIONS
  `DGS_ASSERT(RowInTile, Row < TileDim, clk_i, rst_ni)
  `DGS_ASSERT(
      FlushEmpties,
      flush_i |=> ##FeedLat(flush_o && !ctl_o.live && !ctl_o.item && !ctl_o.first && !ctl_o.second && !ctl_o.marker && !ctl_o.capture && !shift_trans_o && !shift_sum_o),
      clk_i, rst_ni)
  `DGS_ASSERT(EventsInOrder, !$past(flush_q, FeedLat - 1) |=> (ctl_o == $past(ctl_i, FeedLat)),
              clk_i, rst_ni)

endmodule

// Spherical-harmonics color of one Gaussian-view per clock.
`include "dgs_assert.svh"

module dgs_sh
  import dgs_pkg::*;
  import dgs_front_pkg::*;
#(
    parameter int unsigned ShDegreeMax = 3
) (
    input  logic               clk_i,
    input  logic               rst_ni,
    input  dgs_pkg::job_t      job_i,
    input  logic               job_start_i,
    input  logic               job_flush_i,
    output logic               idle_o,
    input  logic               sh_valid_i,
    output logic               sh_ready_o,
    input  dgs_pkg::gauss_sh_t sh_i,
    output logic               color_valid_o,
    input  logic               color_ready_i,
    output dgs_pkg::color_t    color_o
);

  localparam int unsigned NumBasis = (ShDegreeMax + 1) * (ShDegreeMax + 1);
  localparam int unsigned NumCoef = 3 * NumBasis;
  localparam int unsigned BasisLat = (ShDegreeMax == 0) ? 0 :
      ShDirLat + (FpMulSplitLat - FpMulLat) + ((ShDegreeMax == 1) ? ShBasis1Lat :
                  (ShDegreeMax == 2) ? ShBasis2Lat : ShBasis3Lat);
  localparam int unsigned TreeLevels = $clog2(NumBasis);
  localparam int unsigned NumLeaves = 1 << TreeLevels;
  localparam int unsigned SumLat = BasisLat + FpMulSplitLat + TreeLevels * FpAddLat +
      ((TreeLevels > 0) ? (FpAddAlignLat - FpAddLat) : 0);
  localparam int unsigned ShLat = SumLat + FpAddLat + 1;
  localparam int unsigned BufDepth = 1 << $clog2(ShLat + 8);
  localparam int unsigned CreditW = $clog2(BufDepth + 1);

  typedef struct packed {
    gauss_idx_t idx;
    logic       view;
    logic       last;
  } meta_t;

  // JOB FIELDS
  // Taken in every clock, since the control unit holds the job from the clock
  // before the start pulse to the end of the job
  job_t job_q;

  always_ff @(posedge clk_i) begin
    job_q <= job_i;
  end

  // CAMERA CENTRES
  // offset[v] = W^T t = -c of view v, from one multiply-add stepped through 18 terms.
  fp32_t [1:0][2:0] offset_q;
  logic camera_busy;

  if (ShDegreeMax > 0) begin : g_camera
    typedef enum logic [1:0] {
      CamIdle,
      CamIssue,
      CamWait
    } cam_state_e;

    localparam int unsigned MaddLat = FpMulSplitLat + FpAddLat;
    localparam int unsigned WaitW = $clog2(MaddLat + 1);

    cam_state_e state_q, state_d;
    logic view_q;
    logic [1:0] col_q, term_q;
    logic [WaitW-1:0] wait_q;
    fp32_t acc_q, madd_y;
    fp32_t [15:0] matrix;  // view matrix padded to a power of two for the term select
    logic capture;

    assign matrix = {128'd0, job_q.view[view_q].view_matrix};

    // The operands reach the multiplier through the view and term selects, so its partial
    // products take a stage of their own.
    dgs_fp32_madd #(
        .SplitStage(1'b1)
    ) u_madd (
        .clk_i (clk_i),
        .rst_ni(rst_ni),
        .a_i   (matrix[{term_q, col_q}]),
        .b_i   (matrix[{term_q, 2'd3}]),
        .c_i   ((term_q == 2'd0) ? FpZero : acc_q),
        .y_o   (madd_y)
    );

    assign capture = (state_q == CamWait) && (wait_q == '0);

    always_comb begin
      state_d = state_q;
      unique case (state_q)
        CamIdle:  state_d = CamIdle;
        CamIssue: state_d = CamWait;
        CamWait: begin
          if (capture) begin
            state_d = (view_q && (col_q == 2'd2) && (term_q == 2'd2)) ? CamIdle : CamIssue;
          end
        end
        default:  state_d = CamIdle;
      endcase
      if (job_start_i) begin
        state_d = CamIssue;
      end
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        state_q <= CamIdle;
        view_q  <= 1'b0;
        col_q   <= '0;
        term_q  <= '0;
        wait_q  <= '0;
      end else begin
        state_q <= state_d;
        if (job_start_i) begin
          view_q <= 1'b0;
          col_q  <= '0;
          term_q <= '0;
        end else if (state_q == CamIssue) begin
          wait_q <= WaitW'(MaddLat - 1);
        end else if (state_q == CamWait) begin
          if (!capture) begin
            wait_q <= wait_q - 1'b1;
          end else if (term_q != 2'd2) begin
            term_q <= term_q + 1'b1;
          end else begin
            term_q <= '0;
            col_q  <= (col_q == 2'd2) ? 2'd0 : col_q + 1'b1;
            view_q <= view_q ^ (col_q == 2'd2);
          end
        end
      end
    end

    always_ff @(posedge clk_i) begin
      if (capture) begin
        acc_q <= madd_y;
        if (term_q == 2'd2) begin
          offset_q[view_q][col_q] <= madd_y;
        end
      end
    end

    assign camera_busy = state_q != CamIdle;

    `DGS_ASSERT(ColumnInRange, col_q <= 2'd2, clk_i, rst_ni)
    `DGS_ASSERT(TermInRange, term_q <= 2'd2, clk_i, rst_ni)
    `DGS_ASSERT(CaptureAtMaddLatency, capture |-> ($past(state_q, MaddLat) == CamIssue), clk_i,
                rst_ni)
  end else begin : g_no_camera
    logic unused_start;
    assign unused_start = job_start_i;
    assign camera_busy = 1'b0;
    assign offset_q = '0;
  end

  // CREDITS AND INPUT
  logic accept, pop;
  logic [CreditW-1:0] credit_q;
  logic in_valid_q;
  meta_t in_q;
  fp32_t [2:0] in_pos_q;

  assign sh_ready_o = job_flush_i || (!camera_busy && (credit_q < CreditW'(BufDepth)));
  assign accept = sh_valid_i && sh_ready_o && !job_flush_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      credit_q   <= '0;
      in_valid_q <= 1'b0;
    end else if (job_flush_i) begin
      credit_q   <= '0;
      in_valid_q <= 1'b0;
    end else begin
      credit_q   <= credit_q + CreditW'(accept) - CreditW'(pop);
      in_valid_q <= accept;
    end
  end

  always_ff @(posedge clk_i) begin
    if (accept) begin
      in_q.idx  <= sh_i.idx;
      in_q.view <= sh_i.view;
      in_q.last <= sh_i.last;
      in_pos_q  <= sh_i.pos;
    end
  end

  // VALID PIPE
  logic out_push;

  dgs_valid_delay #(
      .Depth(ShLat)
  ) u_valid_delay (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .clear_i(job_flush_i),
      .valid_i(in_valid_q),
      .valid_o(out_push)
  );

  // BASIS AND COEFFICIENTS AT THE PRODUCTS
  fp32_t [NumBasis-1:0] basis;
  fp32_t [ NumCoef-1:0] coef;

  assign basis[0] = ShC0;

  if (ShDegreeMax > 0) begin : g_basis
    localparam int unsigned CoefDepth = 1 << $clog2(BasisLat + 2);
    localparam int unsigned CoefAddrW = $clog2(CoefDepth);

    dgs_sh_basis #(
        .ShDegreeMax(ShDegreeMax),
        .OutLat     (BasisLat)
    ) u_basis (
        .clk_i   (clk_i),
        .rst_ni  (rst_ni),
        .pos_i   (in_pos_q),
        .offset_i(offset_q[in_q.view]),
        .basis_o (basis[NumBasis-1:1])
    );

    // The coefficients wait in a RAM whose read trails the free-running write pointer by
    // the basis latency. The read is issued a clock early and its data registered, to
    // keep the wrapper's read select and forward mux out of the multipliers' first stage.
    logic [CoefAddrW-1:0] coef_ptr_q;
    fp32_t [NumCoef-1:0] coef_rdata, coef_q;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        coef_ptr_q <= '0;
      end else begin
        coef_ptr_q <= coef_ptr_q + 1'b1;
      end
    end

    dgs_ram_1r1w #(
        .Width(NumCoef * 32),
        .Depth(CoefDepth)
    ) u_coef_ram (
        .clk_i  (clk_i),
        .rst_ni (rst_ni),
        .we_i   (accept),
        .waddr_i(coef_ptr_q),
        .wdata_i(sh_i.sh[NumCoef-1:0]),
        .re_i   (1'b1),
        .raddr_i(coef_ptr_q - CoefAddrW'(BasisLat - 1)),
        .rdata_o(coef_rdata)
    );

    always_ff @(posedge clk_i) begin
      coef_q <= coef_rdata;
    end

    assign coef = coef_q;

    if (NumCoef < ShCoeffs) begin : g_unused_coef
      logic unused_coef;
      assign unused_coef = ^sh_i.sh[ShCoeffs-1:NumCoef];
    end
  end else begin : g_dc_only
    fp32_t [NumCoef-1:0] coef_q;
    logic unused_pos;

    always_ff @(posedge clk_i) begin
      if (accept) begin
        coef_q <= sh_i.sh[NumCoef-1:0];
      end
    end

    assign coef = coef_q;
    assign unused_pos = ^in_pos_q ^ (^offset_q) ^ (^sh_i.sh[ShCoeffs-1:NumCoef]);
  end

  // PRODUCTS, masked past the job's degree
  // The mask is a register of the job's degree, which holds for the whole job,
  // so that the first adders of the tree see no decode in front of them. Each
  // channel and half word has a copy of its own, and the first adders align in
  // a stage of their own, because the mask select in front of an adder's first
  // stage was the latest path of the block's synthesis.
  logic [2:0][1:0][NumBasis-1:0] basis_used;
  fp32_t [2:0][NumBasis-1:0] product;
  fp32_t [2:0][TreeLevels:0][NumLeaves-1:0] node;

  always_ff @(posedge clk_i) begin
    for (int c = 0; c < 3; c++) begin
      for (int h = 0; h < 2; h++) begin
        for (int k = 0; k < NumBasis; k++) begin
          basis_used[c][h][k] <= k < ((int'(job_q.sh_degree) + 1) * (int'(job_q.sh_degree) + 1));
        end
      end
    end
  end

  // The products take a split stage, because in the block the path from a coefficient
  // register into a 24 x 12 half missed the clock.
  for (genvar c = 0; c < 3; c++) begin : g_channel
    for (genvar k = 0; k < NumBasis; k++) begin : g_product
      dgs_fp32_mul #(
          .SplitStage(1'b1)
      ) u_mul (
          .clk_i (clk_i),
          .rst_ni(rst_ni),
          .a_i   (basis[k]),
          .b_i   (coef[3*k+c]),
          .y_o   (product[c][k])
      );
    end

    // ADDER TREE
    for (genvar k = 0; k < NumLeaves; k++) begin : g_leaf
      if (k < NumBasis) begin : g_term
        assign node[c][0][k] = {basis_used[c][1][k] ? product[c][k][31:16] : FpZero[31:16],
                                basis_used[c][0][k] ? product[c][k][15:0] : FpZero[15:0]};
      end else begin : g_pad
        assign node[c][0][k] = FpZero;
      end
    end

    for (genvar l = 0; l < TreeLevels; l++) begin : g_level
      for (genvar i = 0; i < NumLeaves; i++) begin : g_node
        if (i < (NumLeaves >> (l + 1))) begin : g_add
          dgs_fp32_add #(
              .AlignStage(l == 0)
          ) u_add (
              .clk_i (clk_i),
              .rst_ni(rst_ni),
              .a_i   (node[c][l][2*i]),
              .b_i   (node[c][l][2*i+1]),
              .y_o   (node[c][l+1][i])
          );
        end else begin : g_none
          assign node[c][l+1][i] = FpZero;
        end
      end
    end
  end

  // OFFSET AND CLAMP
  fp32_t [2:0] shifted, rgb_q;

  for (genvar c = 0; c < 3; c++) begin : g_clamp
    dgs_fp32_add u_offset (
        .clk_i (clk_i),
        .rst_ni(rst_ni),
        .a_i   (node[c][TreeLevels][0]),
        .b_i   (FpHalf),
        .y_o   (shifted[c])
    );

    // NaN and negative values go to +0, values from 1.0 upward to 1.0
    always_ff @(posedge clk_i) begin
      if (shifted[c][31] || fp_is_nan(shifted[c][30:0])) begin
        rgb_q[c] <= FpZero;
      end else if (shifted[c][30:0] >= FpOne[30:0]) begin
        rgb_q[c] <= FpOne;
      end else begin
        rgb_q[c] <= shifted[c];
      end
    end
  end

  // OUTPUT
  meta_t meta_out;
  color_t out_record;
  logic buf_valid;
  logic [CreditW-1:0] buf_count;

  dgs_delay #(
      .Width($bits(meta_t)),
      .Depth(ShLat)
  ) u_meta_out (
      .clk_i(clk_i),
      .d_i  (in_q),
      .q_o  (meta_out)
  );

  assign out_record.idx  = meta_out.idx;
  assign out_record.view = meta_out.view;
  assign out_record.last = meta_out.last;
  assign out_record.rgb  = rgb_q;

  dgs_front_outbuf #(
      .Width($bits(color_t)),
      .Depth(BufDepth)
  ) u_outbuf (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (job_flush_i),
      .push_i     (out_push),
      .push_data_i(out_record),
      .out_valid_o(buf_valid),
      .out_ready_i(color_ready_i),
      .out_data_o (color_o),
      .count_o    (buf_count)
  );

  assign color_valid_o = buf_valid && !job_flush_i;
  assign pop = color_valid_o && color_ready_i;

  assign idle_o = (credit_q == '0) && !camera_busy;

  // Scene, projection and output fields of the job belong to other units
  logic unused_job;
  assign unused_job = ^job_q ^ sh_i.nonfinite;

  // ASSERTIONS
  `DGS_ASSERT(CreditInRange, credit_q <= CreditW'(BufDepth), clk_i, rst_ni)
  `DGS_ASSERT(BufferWithinCredit, buf_count <= credit_q, clk_i, rst_ni)
  `DGS_ASSERT(
      ColorHold,
      (color_valid_o && !color_ready_i && !job_flush_i) |=> (job_flush_i || (color_valid_o && $stable
      (color_o))), clk_i, rst_ni)
  `DGS_ASSERT(ShHold,
              (sh_valid_i && !sh_ready_o && !job_flush_i) |=> (job_flush_i || (sh_valid_i && $stable
              (sh_i))), clk_i, rst_ni)
  `DGS_ASSERT_NEVER(AcceptWhileCamera, accept && camera_busy, clk_i, rst_ni)

endmodule

// Job sequencer: start, completion, error and abort handling, status post.
`include "dgs_assert.svh"

module dgs_ctrl_seq
  import dgs_pkg::*;
#(
    localparam int unsigned StatW  = 16 + 4 + 32,
    localparam int unsigned CountW = 4
) (
    input  logic                clk_i,
    input  logic                rst_ni,
    // queue
    input  logic [  CountW-1:0] queued_i,
    output logic                pop_o,
    input  logic                entry_valid_i,
    input  logic                entry_cancel_i,
    input  logic                entry_ok_i,
    input  job_t                entry_job_i,
    input  logic                abort_i,
    output logic                running_o,
    output logic                post_o,
    output logic [   StatW-1:0] post_word_o,
    // units
    output job_t                job_o,
    output logic                job_start_o,
    output logic                job_flush_o,
    input  logic [NumUnits-1:0] unit_idle_i,
    input  logic                job_done_i,
    input  logic                err_keybuf_i,
    input  logic                err_internal_i,
    input  logic                err_spill_i,
    input  logic                mem_err_i,
    // counters
    output logic                counting_o,
    input  logic [        31:0] keys_i
);

  typedef enum logic [2:0] {
    SeqIdle,
    SeqLoad,
    SeqDecide,
    SeqRun,
    SeqFlush
  } seq_e;

  seq_e state_d, state_q;
  job_t job_q;
  logic [15:0] tag_q;
  logic ok_q, cancel_q;
  logic abort_pending_d, abort_pending_q;
  job_status_e code_d, code_q;
  logic all_idle;
  logic job_error;
  job_status_e error_code;

  assign all_idle = (unit_idle_i == '1);

  // First error of the cycle, memory errors ahead of the ones they can cause
  always_comb begin
    job_error  = 1'b1;
    error_code = StatusMem;
    if (mem_err_i) begin
      error_code = StatusMem;
    end else if (err_keybuf_i) begin
      error_code = StatusKeybuf;
    end else if (err_spill_i) begin
      error_code = StatusSpill;
    end else if (err_internal_i) begin
      error_code = StatusInternal;
    end else begin
      job_error = 1'b0;
    end
  end

  // SEQUENCE
  always_comb begin
    state_d = state_q;
    code_d = code_q;
    abort_pending_d = abort_pending_q;
    pop_o = 1'b0;
    job_start_o = 1'b0;
    post_o = 1'b0;
    case (state_q)
      SeqIdle: begin
        if ((queued_i != '0) && all_idle) begin
          pop_o = 1'b1;
          abort_pending_d = abort_i;
          state_d = SeqLoad;
        end
      end
      SeqLoad: begin
        abort_pending_d = abort_pending_q || abort_i;
        state_d = SeqDecide;
      end
      SeqDecide: begin
        if (cancel_q || abort_pending_q || abort_i) begin
          code_d  = StatusAborted;
          post_o  = 1'b1;
          state_d = SeqIdle;
        end else if (!ok_q) begin
          code_d  = StatusParam;
          post_o  = 1'b1;
          state_d = SeqIdle;
        end else begin
          code_d = StatusOk;
          job_start_o = 1'b1;
          state_d = SeqRun;
        end
      end
      SeqRun: begin
        if (job_error) begin
          code_d  = error_code;
          state_d = SeqFlush;
        end else if (abort_i) begin
          code_d  = StatusAborted;
          state_d = SeqFlush;
        end else if (job_done_i && all_idle) begin
          post_o  = 1'b1;
          state_d = SeqIdle;
        end
      end
      SeqFlush: begin
        if (all_idle) begin
          post_o  = 1'b1;
          state_d = SeqIdle;
        end
      end
      default: state_d = SeqIdle;
    endcase
  end

  // The flush leaves from a register of its own, because it reaches every unit
  logic flush_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      flush_q <= 1'b0;
    end else begin
      flush_q <= (state_d == SeqFlush);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= SeqIdle;
      code_q <= StatusOk;
      abort_pending_q <= 1'b0;
      ok_q <= 1'b0;
      cancel_q <= 1'b0;
      tag_q <= '0;
    end else begin
      state_q <= state_d;
      code_q <= code_d;
      abort_pending_q <= abort_pending_d;
      if (entry_valid_i) begin
        ok_q <= entry_ok_i;
        cancel_q <= entry_cancel_i;
        tag_q <= entry_job_i.tag;
      end
    end
  end

  // Every unit registers the job at its port, so the job is loaded from the
  // head entry while idle, at the pop at the latest, and is in place from the
  // clock before the start pulse. Only entries that passed the checks are taken.
  always_ff @(posedge clk_i) begin
    if ((state_q == SeqIdle) && (queued_i != '0) && entry_ok_i) begin
      job_q <= entry_job_i;
    end
  end

  assign job_o = job_q;
  assign job_flush_o = flush_q;
  assign running_o = (state_q != SeqIdle);
  assign counting_o = (state_q == SeqRun) || (state_q == SeqFlush);
  assign post_word_o = {tag_q, code_d, counting_o ? keys_i : 32'd0};

  `DGS_ASSERT(entry_arrives, (state_q == SeqLoad) |-> entry_valid_i, clk_i, rst_ni)
  `DGS_ASSERT(flush_of_state, flush_q == (state_q == SeqFlush), clk_i, rst_ni)
  `DGS_ASSERT(stop_next_clock, ((state_q == SeqRun) && (abort_i || job_error)) |=> job_flush_o,
              clk_i, rst_ni)
  `DGS_ASSERT_NEVER(start_busy, job_start_o && !all_idle, clk_i, rst_ni)
  `DGS_ASSERT_NEVER(start_in_flush, job_start_o && job_flush_o, clk_i, rst_ni)
  `DGS_ASSERT(job_stable, (state_q == SeqRun || state_q == SeqFlush) |-> $stable(job_q), clk_i,
              rst_ni)
  `DGS_ASSERT(job_before_start, job_start_o |-> $stable(job_q), clk_i, rst_ni)
  `DGS_ASSERT(job_of_entry, job_start_o |-> (job_q == $past(entry_job_i, 2)), clk_i, rst_ni)
  `DGS_ASSERT(state_known, !$isunknown(state_q), clk_i, rst_ni)

endmodule

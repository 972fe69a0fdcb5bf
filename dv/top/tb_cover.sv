`include "dgs_config.svh"

module tb_cover;
  import dgs_pkg::*;
  import dgs_raster_pkg::*;

  localparam int unsigned SortEntries = `DGS_SORT_ENTRIES;
  localparam int unsigned Spills = 2;

  logic clk;
  logic rst_n;
  job_t job;
  logic job_start;

  assign clk = tb_top.clk;
  assign rst_n = tb_top.u_dut.rst_n;
  assign job = tb_top.u_dut.job;
  assign job_start = tb_top.u_dut.job_start;

  // STATUS CODES
  logic post;
  job_status_e code;

  assign post = tb_top.u_dut.u_ctrl.u_seq.post_o;
  assign code = tb_top.u_dut.u_ctrl.u_seq.code_d;

  cp_status_ok :
  cover property (@(posedge clk) post && code == StatusOk);
  cp_status_param :
  cover property (@(posedge clk) post && code == StatusParam);
  cp_status_mem :
  cover property (@(posedge clk) post && code == StatusMem);
  cp_status_keybuf :
  cover property (@(posedge clk) post && code == StatusKeybuf);
  cp_status_spill :
  cover property (@(posedge clk) post && code == StatusSpill);
  cp_status_internal :
  cover property (@(posedge clk) post && code == StatusInternal);
  cp_status_aborted :
  cover property (@(posedge clk) post && code == StatusAborted);

  // JOB FIELDS
  cp_rec_fp16 :
  cover property (@(posedge clk) job_start && job.rec_fmt == RecFp16);
  cp_rec_fp32 :
  cover property (@(posedge clk) job_start && job.rec_fmt == RecFp32);

  cp_rgba8_color :
  cover property (@(posedge clk) job_start && job.out_fmt == OutRgba8 && job.color_en);
  cp_rgba8_depth :
  cover property (@(posedge clk) job_start && job.out_fmt == OutRgba8 && job.depth_en);
  cp_rgba8_trans :
  cover property (@(posedge clk) job_start && job.out_fmt == OutRgba8 && job.trans_en);
  cp_fp16_color :
  cover property (@(posedge clk) job_start && job.out_fmt == OutFp16 && job.color_en);
  cp_fp16_depth :
  cover property (@(posedge clk) job_start && job.out_fmt == OutFp16 && job.depth_en);
  cp_fp16_trans :
  cover property (@(posedge clk) job_start && job.out_fmt == OutFp16 && job.trans_en);

  cp_sh_degree_0 :
  cover property (@(posedge clk) job_start && job.sh_degree == 2'd0);
  cp_sh_degree_1 :
  cover property (@(posedge clk) job_start && job.sh_degree == 2'd1);
  cp_sh_degree_2 :
  cover property (@(posedge clk) job_start && job.sh_degree == 2'd2);
  cp_sh_degree_3 :
  cover property (@(posedge clk) job_start && job.sh_degree == 2'd3);

  cp_views_1 :
  cover property (@(posedge clk) job_start && job.view_count == 2'd1);
  cp_views_2 :
  cover property (@(posedge clk) job_start && job.view_count == 2'd2);

  // BAND SPLITS
  // Bands are counted per view, and a view's count is closed by the first band of the next view.
  logic band_take;
  band_t band;
  int unsigned view_bands;
  logic view_closed;
  int unsigned closed_bands;

  assign band_take = tb_top.u_dut.band_valid && tb_top.u_dut.band_ready;
  assign band = tb_top.u_dut.band;

  always_ff @(posedge clk) begin
    view_closed <= 1'b0;
    if (job_start) begin
      view_bands <= 0;
    end else if (band_take) begin
      if (band.first_row == '0 && view_bands != 0) begin
        view_closed  <= 1'b1;
        closed_bands <= view_bands;
        view_bands   <= 1;
      end else begin
        view_bands <= view_bands + 1;
      end
      if (band.last) begin
        view_closed  <= 1'b1;
        closed_bands <= (band.first_row == '0) ? 1 : view_bands + 1;
      end
    end
  end

  cp_bands_one :
  cover property (@(posedge clk) view_closed && closed_bands == 1);
  cp_bands_two :
  cover property (@(posedge clk) view_closed && closed_bands == 2);
  cp_bands_many :
  cover property (@(posedge clk) view_closed && closed_bands > 2);
  cp_band_at_cap :
  cover property (@(posedge clk)
    band_take && job.band_cap != '0 && 32'(band.rows) == 32'(job.band_cap));

  // LIST LENGTHS
  logic list_start;
  logic [31:0] list_count;

  assign list_start = tb_top.u_dut.u_sorter.list_start;
  assign list_count = 32'(tb_top.u_dut.u_sorter.entry_head.count);

  cp_list_empty :
  cover property (@(posedge clk) list_start && list_count == 0);
  cp_list_short :
  cover property (@(posedge clk) list_start && list_count != 0 && list_count <= SortEntries);
  cp_list_runs :
  cover property (@(posedge clk)
    list_start && list_count > SortEntries && list_count <= 16 * SortEntries);
  cp_list_spill :
  cover property (@(posedge clk) list_start && list_count > 16 * SortEntries);

  // Passes of one long list, counted at each pass end of the spill unit
  logic spill_start, spill_pass_end;
  int unsigned spill_passes;

  assign spill_start = tb_top.u_dut.u_sorter.u_spill.long_valid_i;
  assign spill_pass_end = tb_top.u_dut.u_sorter.u_spill.phase_end;

  always_ff @(posedge clk) begin
    if (spill_start) spill_passes <= 0;
    else if (spill_pass_end) spill_passes <= spill_passes + 1;
  end

  cp_list_two_passes :
  cover property (@(posedge clk) spill_pass_end && spill_passes + 1 >= Spills);

  // TERMINATION IN THE SORTER
  logic [1:0] merge_abort, merge_memory, merge_runs;
  logic spill_kill;

  for (genvar p = 0; p < 2; p++) begin : g_merger
    assign merge_abort[p]  = tb_top.u_dut.u_sorter.g_merger[p].u_merger.abort;
    assign merge_memory[p] = tb_top.u_dut.u_sorter.g_merger[p].u_merger.cur_q.from_memory;
    assign merge_runs[p]   = tb_top.u_dut.u_sorter.g_merger[p].u_merger.cur_q.to_runs;
  end

  assign spill_kill = tb_top.u_dut.u_sorter.u_spill.kill;

  cp_term_scratch_merge :
  cover property (@(posedge clk) |(merge_abort & ~merge_memory));
  cp_term_memory_stream :
  cover property (@(posedge clk) |(merge_abort & merge_memory & ~merge_runs));
  cp_term_spill_pass :
  cover property (@(posedge clk) spill_kill && |(merge_memory & merge_runs));

  // TERMINATION IN THE RASTER
  // The done flags reach the termination test about 40 clocks after the splat that completes
  // the tile, by when the tile may have taken more splats or ended on its end token. The points
  // are therefore sampled when a tile is first seen done, and the index of the splat at the
  // termination stage is compared with the splats taken and with the way the tile ended.
  localparam int unsigned SeqSlots = 16;

  ctl_t ctl_term;
  logic done_sample, done_all, take_first, take_item, tile_start, tile_finish, finish_on_end;
  tile_seq_t done_seq, start_seq, cur_seq;
  logic term_item_q, term_first_q;
  int unsigned term_index;
  int unsigned taken[SeqSlots];
  logic [SeqSlots-1:0] ended_q, seen_q;
  logic done_new;
  logic [3:0] done_slot;

  assign ctl_term = tb_top.u_dut.u_raster.g_row[0].u_row.ctl_q[StTerm];
  assign done_sample = tb_top.u_dut.u_raster.u_ctrl.term_q;
  assign done_all = 1'b1;  // the row flags already hold the slot sample
  assign done_seq = tb_top.u_dut.u_raster.u_ctrl.term_seq_q;
  assign take_first = tb_top.u_dut.u_raster.u_ctrl.take_first;
  assign take_item = tb_top.u_dut.u_raster.u_ctrl.take_item;
  assign tile_start = tb_top.u_dut.u_raster.u_ctrl.start;
  assign tile_finish = tb_top.u_dut.u_raster.u_ctrl.finish;
  assign start_seq = tb_top.u_dut.u_raster.u_ctrl.new_tile.seq;
  assign cur_seq = tb_top.u_dut.u_raster.u_ctrl.cur_tile_q.seq;
  assign finish_on_end = tile_finish && tb_top.u_dut.u_raster.u_ctrl.cur_end &&
      !tb_top.u_dut.u_raster.u_ctrl.term_pending_q;
  assign done_slot = done_seq[3:0];
  assign done_new = done_sample && done_all && !seen_q[done_slot];

  // splats taken per tile at the slot decision
  always_ff @(posedge clk) begin
    if (tile_finish) ended_q[cur_seq[3:0]] <= finish_on_end;
    if (tile_start) begin
      taken[start_seq[3:0]]   <= take_first ? 1 : 0;
      ended_q[start_seq[3:0]] <= 1'b0;
      seen_q[start_seq[3:0]]  <= 1'b0;
    end else if (take_item) begin
      taken[cur_seq[3:0]] <= taken[cur_seq[3:0]] + 1;
    end
    if (done_new) seen_q[done_slot] <= 1'b1;
  end

  // index of the splat at the termination stage, counted where the done flags are sampled
  logic term_sample_q;

  always_ff @(posedge clk) begin
    term_item_q   <= ctl_term.item;
    term_first_q  <= ctl_term.first;
    term_sample_q <= tb_top.u_dut.u_raster.g_row[0].u_row.slot_end;
    if (term_sample_q && term_item_q) begin
      term_index <= term_first_q ? 1 : term_index + 1;
    end
  end

  cp_term_raster_first :
  cover property (@(posedge clk) done_new && term_index == 1);
  cp_term_raster_middle :
  cover property (@(posedge clk) done_new && term_index > 1 && taken[done_slot] > term_index);
  cp_term_raster_last :
  cover property (@(posedge clk)
    done_new && term_index > 1 && ended_q[done_slot] && taken[done_slot] == term_index);

  // MEMORY ERRORS
  logic mem_err;
  client_e mem_err_client;

  assign mem_err = tb_top.u_dut.mem_err;
  assign mem_err_client = tb_top.u_dut.mem_err_client;

  cp_mem_err_fetch :
  cover property (@(posedge clk) mem_err && mem_err_client == ClientFetch);
  cp_mem_err_binner :
  cover property (@(posedge clk) mem_err && mem_err_client == ClientBinner);
  cp_mem_err_sorter :
  cover property (@(posedge clk) mem_err && mem_err_client == ClientSorter);
  cp_mem_err_splat :
  cover property (@(posedge clk) mem_err && mem_err_client == ClientSplat);
  cp_mem_err_writer :
  cover property (@(posedge clk) mem_err && mem_err_client == ClientWriter);

  // BACKPRESSURE AND FULL QUEUES
  cp_axi_aw_stall :
  cover property (@(posedge clk) tb_top.axi_awvalid && !tb_top.axi_awready);
  cp_axi_w_stall :
  cover property (@(posedge clk) tb_top.axi_wvalid && !tb_top.axi_wready);
  cp_axi_ar_stall :
  cover property (@(posedge clk) tb_top.axi_arvalid && !tb_top.axi_arready);
  cp_axi_r_stall :
  cover property (@(posedge clk) tb_top.axi_rvalid && !tb_top.axi_rready);
  cp_axi_b_stall :
  cover property (@(posedge clk) tb_top.axi_bvalid && !tb_top.axi_bready);
  cp_axil_aw_stall :
  cover property (@(posedge clk) tb_top.axil_awvalid && !tb_top.axil_awready);
  cp_axil_w_stall :
  cover property (@(posedge clk) tb_top.axil_wvalid && !tb_top.axil_wready);
  cp_axil_ar_stall :
  cover property (@(posedge clk) tb_top.axil_arvalid && !tb_top.axil_arready);
  cp_axil_r_stall :
  cover property (@(posedge clk) tb_top.axil_rvalid && !tb_top.axil_rready);
  cp_axil_b_stall :
  cover property (@(posedge clk) tb_top.axil_bvalid && !tb_top.axil_bready);

  cp_read_ids_full :
  cover property (@(posedge clk) rst_n && tb_top.u_dut.u_mem_port.u_rd.id_free_q == '0);
  cp_write_slots_full :
  cover property (@(posedge clk)
    rst_n && 32'(tb_top.u_dut.u_mem_port.u_wr.total_q) == MaxWritesInFlight);

  for (genvar c = 0; c < NumClients; c++) begin : g_client
    if (c != ClientWriter) begin : g_read
      cp_client_read_stall :
      cover property (@(posedge clk) tb_top.u_dut.rd_req_valid[c] && !tb_top.u_dut.rd_req_ready[c]);
      cp_client_beat_stall :
      cover property (@(posedge clk) tb_top.u_dut.rd_valid[c] && !tb_top.u_dut.rd_ready[c]);
    end
    if (c != ClientFetch && c != ClientSplat) begin : g_write
      cp_client_write_stall :
      cover property (@(posedge clk) tb_top.u_dut.wr_req_valid[c] && !tb_top.u_dut.wr_req_ready[c]);
      cp_client_wbeat_stall :
      cover property (@(posedge clk) tb_top.u_dut.wr_valid[c] && !tb_top.u_dut.wr_ready[c]);
    end
  end

  // RESET
  logic traffic;

  assign traffic = tb_top.axi_arvalid || tb_top.axi_awvalid || tb_top.axi_wvalid ||
      tb_top.axi_rvalid || tb_top.axi_bvalid || tb_top.axil_awvalid || tb_top.axil_arvalid ||
      tb_top.axil_wvalid || tb_top.axil_rvalid || tb_top.axil_bvalid;

  cp_reset_in_traffic :
  cover property (@(posedge clk) !tb_top.rst_n && $past(tb_top.rst_n && traffic));
  cp_reset_job_running :
  cover property (@(posedge clk) !tb_top.rst_n && $past(
      tb_top.rst_n && tb_top.u_dut.u_ctrl.u_seq.state_q != 3'd0
  ));
  cp_access_after_reset :
  cover property (@(posedge clk) rst_n && !$past(
      rst_n
  ) && (tb_top.axil_awvalid || tb_top.axil_arvalid));

  // JOB QUEUE AND ABORT
  logic abort, running;
  logic [3:0] queued;
  logic [2:0] seq_state;
  logic pass1, binner_idle;

  assign abort = tb_top.u_dut.u_ctrl.abort;
  assign queued = tb_top.u_dut.u_ctrl.u_seq.queued_i;
  assign seq_state = tb_top.u_dut.u_ctrl.u_seq.state_q;
  assign pass1 = tb_top.u_dut.perf_pass1;
  assign binner_idle = tb_top.u_dut.unit_idle[UnitBinner];

  cp_queue_full :
  cover property (@(posedge clk) tb_top.u_dut.u_ctrl.refused);
  cp_abort_idle :
  cover property (@(posedge clk) abort && seq_state == 3'd0 && queued == '0);
  cp_abort_queued :
  cover property (@(posedge clk) abort && queued != '0);
  cp_abort_load :
  cover property (@(posedge clk) abort && (seq_state == 3'd1 || seq_state == 3'd2));
  cp_abort_pass_one :
  cover property (@(posedge clk) abort && seq_state == 3'd3 && pass1);
  cp_abort_binning :
  cover property (@(posedge clk) abort && seq_state == 3'd3 && !pass1 && !binner_idle);
  cp_abort_back_end :
  cover property (@(posedge clk) abort && seq_state == 3'd3 && binner_idle);
  cp_abort_flush :
  cover property (@(posedge clk) abort && seq_state == 3'd4);

  // BLEND ARRAY TREE
  // Taken from the raster's ports and the testbench's row count of the tile at its output
  logic raster_start, raster_flush, raster_term, raster_half;
  tile_seq_t raster_term_seq, last_seq;
  logic last_seen, last_terminated;

  assign raster_start = tb_top.u_dut.u_raster.job_start_i;
  assign raster_flush = tb_top.u_dut.u_raster.job_flush_i;
  assign raster_term = tb_top.u_dut.u_raster.term_valid_o;
  assign raster_term_seq = tb_top.u_dut.u_raster.term_seq_o;
  assign raster_half = tb_top.drain_rows > 0 && tb_top.drain_rows < 16;

  // whether the last tile of the job before terminated
  always_ff @(posedge clk) begin
    if (raster_start) begin
      last_seen <= 1'b0;
      last_terminated <= 1'b0;
    end else begin
      for (int s = 0; s < 2; s++) begin
        if (tb_top.u_dut.u_raster.splat_valid_i[s] && tb_top.u_dut.u_raster.splat_ready_o[s] &&
            tb_top.u_dut.u_raster.splat_tok_i[s].tile.last) begin
          last_seen <= 1'b1;
          last_seq  <= tb_top.u_dut.u_raster.splat_tok_i[s].tile.seq;
        end
      end
      if (raster_term && last_seen && raster_term_seq == last_seq) last_terminated <= 1'b1;
    end
  end

  cp_flush_half_drained :
  cover property (@(posedge clk) raster_flush && raster_half);
  cp_abort_half_drained :
  cover property (@(posedge clk) abort && raster_half);
  cp_mem_err_half_drained :
  cover property (@(posedge clk) mem_err && raster_half);
  cp_start_after_terminated_last :
  cover property (@(posedge clk) raster_start && last_terminated);

  // A tile terminates while its TokEnd waits in the port stage of its stream, taken at the
  // port in an earlier clock and not read by the controller in the pulse's clock
  logic [1:0] end_in_head, end_in_skid;
  logic term_end_held;

  for (genvar h = 0; h < 2; h++) begin : g_port_end
    assign end_in_head[h] = tb_top.u_dut.u_raster.g_port[h].u_port.head_valid_q &&
        !tb_top.u_dut.u_raster.g_port[h].u_port.pop &&
        tb_top.u_dut.u_raster.g_port[h].u_port.head_q.kind == TokEnd &&
        tb_top.u_dut.u_raster.g_port[h].u_port.head_q.tile.seq == raster_term_seq;
    assign end_in_skid[h] = tb_top.u_dut.u_raster.g_port[h].u_port.skid_valid_q[0] &&
        tb_top.u_dut.u_raster.g_port[h].u_port.skid_q.kind == TokEnd &&
        tb_top.u_dut.u_raster.g_port[h].u_port.skid_q.tile.seq == raster_term_seq;
  end

  assign term_end_held = raster_term && |(end_in_head | end_in_skid);

  cp_term_after_port_end :
  cover property (@(posedge clk) term_end_held);

  cp_dilation_bound :
  cover property (@(posedge clk) job_start && job.dilation == 32'h3A80_0000);

endmodule

bind tb_top tb_cover u_tb_cover ();

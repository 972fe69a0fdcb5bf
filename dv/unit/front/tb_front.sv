// Testbench of fetch, projection and SH color against the float64 reference.

module tb_front;

  import dgs_pkg::*;
  import tb_front_pkg::*;

  parameter int unsigned ShDegreeMax = 3;

  localparam int unsigned MaxGauss = 1024;
  localparam longint WatchdogCycles = 400000;

  // ERROR BOUNDS
  localparam real MeanTol = 1.0e-4;  // pixels, plus MeanRelTol of |f x / z|
  localparam real MeanRelTol = 4.0e-6;
  localparam real ConicTol = 2.0e-3;  // relative, a and e
  localparam real ConicRTol = 2.0e-3;  // relative to max(|r|, 1)
  localparam real ColorTol = 1.0e-5;  // absolute
  localparam real CullMargin = 1.0e-4;  // relative distance from a threshold
  localparam real OffscreenMargin = 0.01;  // pixels

  // CLOCK AND RESET
  logic   clk;
  logic   rst_n;
  longint cycle;

  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  always @(posedge clk) begin
    cycle <= (cycle < 0) ? 0 : cycle + 1;
  end

  // JOB
  job_t job;
  logic job_start = 1'b0;
  logic job_flush = 1'b0;
  logic direct = 1'b0;  // projection and SH fed by the testbench, not by fetch

  // DUT SIGNALS
  logic fetch_idle, project_idle, sh_idle;
  logic rd_req_valid, rd_req_ready;
  rd_req_t rd_req;
  logic rd_valid, rd_ready;
  rd_beat_t rd_beat;
  logic fetch_geo_valid, fetch_geo_ready, fetch_sh_valid, fetch_sh_ready;
  gauss_geo_t fetch_geo;
  gauss_sh_t  fetch_sh;
  logic perf_nonfinite, perf_proj, perf_cull;
  logic geo_valid, geo_ready, sh_valid, sh_ready;
  gauss_geo_t geo;
  gauss_sh_t  sh;
  logic drive_geo_valid, drive_sh_valid;
  gauss_geo_t drive_geo;
  gauss_sh_t  drive_sh;
  logic proj_valid, proj_ready, color_valid, color_ready;
  proj_t  proj;
  color_t color;

  dgs_fetch u_fetch (
      .clk_i             (clk),
      .rst_ni            (rst_n),
      .job_i             (job),
      .job_start_i       (job_start),
      .job_flush_i       (job_flush),
      .idle_o            (fetch_idle),
      .mem_rd_req_valid_o(rd_req_valid),
      .mem_rd_req_ready_i(rd_req_ready),
      .mem_rd_req_o      (rd_req),
      .mem_rd_valid_i    (rd_valid),
      .mem_rd_ready_o    (rd_ready),
      .mem_rd_beat_i     (rd_beat),
      .geo_valid_o       (fetch_geo_valid),
      .geo_ready_i       (fetch_geo_ready),
      .geo_o             (fetch_geo),
      .sh_valid_o        (fetch_sh_valid),
      .sh_ready_i        (fetch_sh_ready),
      .sh_o              (fetch_sh),
      .perf_nonfinite_o  (perf_nonfinite)
  );

  assign geo_valid = direct ? drive_geo_valid : fetch_geo_valid;
  assign geo = direct ? drive_geo : fetch_geo;
  assign sh_valid = direct ? drive_sh_valid : fetch_sh_valid;
  assign sh = direct ? drive_sh : fetch_sh;
  // In direct mode fetch still runs, and its outputs are checked and dropped
  assign fetch_geo_ready = direct || geo_ready;
  assign fetch_sh_ready = direct || sh_ready;

  dgs_project u_project (
      .clk_i       (clk),
      .rst_ni      (rst_n),
      .job_i       (job),
      .job_start_i (job_start),
      .job_flush_i (job_flush),
      .idle_o      (project_idle),
      .geo_valid_i (geo_valid),
      .geo_ready_o (geo_ready),
      .geo_i       (geo),
      .proj_valid_o(proj_valid),
      .proj_ready_i(proj_ready),
      .proj_o      (proj),
      .perf_proj_o (perf_proj),
      .perf_cull_o (perf_cull)
  );

  dgs_sh #(
      .ShDegreeMax(ShDegreeMax)
  ) u_sh (
      .clk_i        (clk),
      .rst_ni       (rst_n),
      .job_i        (job),
      .job_start_i  (job_start),
      .job_flush_i  (job_flush),
      .idle_o       (sh_idle),
      .sh_valid_i   (sh_valid),
      .sh_ready_o   (sh_ready),
      .sh_i         (sh),
      .color_valid_o(color_valid),
      .color_ready_i(color_ready),
      .color_o      (color)
  );

  // SCENE
  int unsigned num_gauss;
  int unsigned num_views;
  gauss_s scene[MaxGauss];
  logic [31:0] field_bits[MaxGauss][59];  // binary16 in bits 15:0 for FP16 records
  byte unsigned memory[longint];

  // MEMORY MODEL
  typedef struct {
    longint addr;
    int beats;
    longint due;
  } mem_req_s;

  mem_req_s mem_queue[$];
  int req_ready_pct = 70;
  int beat_valid_pct = 80;
  int latency_min = 4;
  int latency_max = 60;
  int beat_pos;
  int err_beat_at = -1;  // beat number that returns with err, -1 for none
  int beats_sent;
  int max_in_flight;
  longint scene_end;

  always @(posedge clk) begin
    if (!rst_n) begin
      rd_req_ready <= 1'b0;
      rd_valid <= 1'b0;
      mem_queue.delete();
      beat_pos = 0;
    end else begin
      if (rd_req_valid && rd_req_ready) begin
        if (!(rd_req.len inside {8'd0, 8'd1, 8'd3, 8'd7, 8'd15}) || rd_req.narrow) begin
          $error("bad burst length %0d", rd_req.len);
        end
        if ((rd_req.addr % (64 * (rd_req.len + 1))) != 0) begin
          $error("burst at %h not aligned to its size", rd_req.addr);
        end
        if ((rd_req.addr < job.scene_base) || (rd_req.addr + 64 * (rd_req.len + 1) > scene_end)) begin
          $error("burst at %h outside the scene", rd_req.addr);
        end
        mem_queue.push_back('{addr: rd_req.addr, beats: rd_req.len + 1,
                            due: cycle + latency_min + $urandom_range(latency_max - latency_min)});
        if (mem_queue.size() > max_in_flight) max_in_flight = mem_queue.size();
      end
      rd_req_ready <= ($urandom_range(99) < req_ready_pct);

      if (rd_valid && rd_ready) begin
        beat_pos   = beat_pos + 1;
        beats_sent = beats_sent + 1;
        if (beat_pos == mem_queue[0].beats) begin
          void'(mem_queue.pop_front());
          beat_pos = 0;
        end
      end
      if ((mem_queue.size() != 0) && (mem_queue[0].due <= cycle) &&
          (!rd_valid || rd_ready) && ($urandom_range(
              99
          ) < beat_valid_pct)) begin
        for (int b = 0; b < 64; b++) begin
          rd_beat.data[8*b+:8] <= memory.exists(mem_queue[0].addr + 64 * beat_pos + b) ?
              memory[mem_queue[0].addr+64*beat_pos+b] : 8'hA5;
        end
        rd_beat.last <= (beat_pos == mem_queue[0].beats - 1);
        rd_beat.err <= (beats_sent == err_beat_at);
        rd_valid <= 1'b1;
      end else if (rd_ready) begin
        rd_valid <= 1'b0;
      end
    end
  end

  // OUTPUT SINKS
  int proj_ready_pct = 100;
  int color_ready_pct = 100;

  always @(posedge clk) begin
    proj_ready  <= ($urandom_range(99) < proj_ready_pct);
    color_ready <= ($urandom_range(99) < color_ready_pct);
  end

  // DIRECT DRIVERS
  gauss_geo_t geo_items[$];
  gauss_sh_t  sh_items [$];
  longint first_accept_cycle, last_proj_cycle, first_proj_cycle;
  longint first_sh_cycle, first_color_cycle, last_color_cycle, first_beat_cycle, first_geo_cycle;
  int geo_stalls, sh_stalls;

  always @(posedge clk) begin
    if (drive_geo_valid && geo_ready) begin
      void'(geo_items.pop_front());
    end
    if (drive_sh_valid && sh_ready) begin
      void'(sh_items.pop_front());
    end
    if (direct && drive_geo_valid && !geo_ready && !u_project.setup_busy) geo_stalls++;
    if (direct && drive_sh_valid && !sh_ready && !u_sh.camera_busy) sh_stalls++;
    drive_geo_valid <= direct && (geo_items.size() != 0);
    drive_sh_valid  <= direct && (sh_items.size() != 0);
    if (geo_items.size() != 0) drive_geo <= geo_items[0];
    if (sh_items.size() != 0) drive_sh <= sh_items[0];
  end

  // SCOREBOARD
  int errors = 0;
  int proj_seen, color_seen, geo_seen, sh_seen;
  int cull_count[8];
  int ambiguous;
  int perf_proj_count, perf_cull_count, perf_nonfinite_count, nonfinite_expected;
  bit check_outputs = 1'b1;
  bit verbose = 1'b0;
  real worst_mean, worst_conic_a, worst_conic_e, worst_conic_r, worst_color;
  int worst_radius;

  function automatic real rel_err(real got, real want);
    return abs_r(got - want) / ((abs_r(want) > 1.0e-30) ? abs_r(want) : 1.0e-30);
  endfunction

  function automatic int item_index(int n);
    return n / num_views;
  endfunction

  string job_name = "";

  task automatic fail(string what);
    errors++;
    if (errors < 20) $error("%s: %s", job_name, what);
  endtask

  function automatic bit reason_ambiguous(proj_s want, cull_e got);
    cull_e lo, hi;
    lo = (got < want.cull) ? got : want.cull;
    hi = (got < want.cull) ? want.cull : got;
    if (lo == CullNone) lo = hi;
    if (want.cull == CullNone || got == CullNone) begin
      lo = (want.cull == CullNone) ? got : want.cull;
    end
    unique case (lo)
      CullPlane: return abs_r(want.margin_plane) < CullMargin;
      CullNear: return want.margin_near < CullMargin;
      CullGuard: return abs_r(want.margin_guard) < CullMargin;
      CullDet: return want.margin_det < CullMargin;
      CullOffscreen: return abs_r(want.margin_offscreen) < OffscreenMargin + 1.0;
      default: return 1'b0;
    endcase
  endfunction

  always @(posedge clk) begin
    if (rst_n) begin
      if (perf_proj) perf_proj_count++;
      if (perf_cull) perf_cull_count++;
      if (perf_nonfinite) perf_nonfinite_count++;
      if (direct && geo_valid && geo_ready && (first_accept_cycle < 0)) begin
        first_accept_cycle = cycle;
      end
      if (!direct && fetch_geo_valid && fetch_geo_ready && (first_accept_cycle < 0)) begin
        first_accept_cycle = cycle;
      end
      if (sh_valid && sh_ready && (first_sh_cycle < 0)) first_sh_cycle = cycle;
      if (rd_valid && rd_ready && (first_beat_cycle < 0)) first_beat_cycle = cycle;
      if (fetch_geo_valid && fetch_geo_ready && (first_geo_cycle < 0)) first_geo_cycle = cycle;
      if (fetch_geo_valid && fetch_geo_ready && check_outputs) check_geo(fetch_geo);
      if (fetch_sh_valid && fetch_sh_ready && check_outputs) check_sh(fetch_sh);
      if (proj_valid && proj_ready) begin
        if (first_proj_cycle < 0) first_proj_cycle = cycle;
        last_proj_cycle = cycle;
        if (check_outputs) check_proj(proj);
        proj_seen++;
      end
      if (color_valid && color_ready) begin
        if (first_color_cycle < 0) first_color_cycle = cycle;
        last_color_cycle = cycle;
        if (check_outputs) check_color(color);
        color_seen++;
      end
    end
  end

  function automatic logic [31:0] expected_field(int g, int f);
    if (job.rec_fmt == RecFp32) begin
      return (f < 23) ? field_bits[g][f] : 32'd0;
    end
    return real_to_f32(f16_to_real(field_bits[g][f][15:0]));
  endfunction

  function automatic bit same_field(logic [31:0] got, logic [31:0] want);
    if ((want[30:23] == 8'hFF) && (want[22:0] != 0)) begin
      return (got[30:23] == 8'hFF) && (got[22:0] != 0);
    end
    return got == want;
  endfunction

  task automatic check_geo(gauss_geo_t item);
    int g = item_index(geo_seen);
    int v = geo_seen % num_views;
    if ((item.idx != g) || (item.view != v)) begin
      fail($sformatf("geo order: got %0d/%0d want %0d/%0d", item.idx, item.view, g, v));
    end
    if (item.last != (geo_seen == num_gauss * num_views - 1)) fail("geo last flag");
    if (item.nonfinite != scene[g].nonfinite) begin
      fail($sformatf("geo %0d nonfinite flag %0d", g, item.nonfinite));
    end
    for (int c = 0; c < 3; c++) begin
      if (!same_field(item.pos[c], expected_field(g, c))) fail($sformatf("geo %0d pos", g));
      if (!same_field(item.scale[c], expected_field(g, 3 + c))) fail($sformatf("geo %0d scale", g));
    end
    for (int c = 0; c < 4; c++) begin
      if (!same_field(item.rot[c], expected_field(g, 6 + c))) fail($sformatf("geo %0d rot", g));
    end
    if (!same_field(item.opacity, expected_field(g, 10))) fail($sformatf("geo %0d opacity", g));
    geo_seen++;
  endtask

  task automatic check_sh(gauss_sh_t item);
    int g = item_index(sh_seen);
    int v = sh_seen % num_views;
    if ((item.idx != g) || (item.view != v)) fail("sh order");
    if (item.last != (sh_seen == num_gauss * num_views - 1)) fail("sh last flag");
    for (int k = 0; k < 48; k++) begin
      if (!same_field(item.sh[k], expected_field(g, 11 + k))) begin
        fail($sformatf("sh %0d coefficient %0d: %h", g, k, item.sh[k]));
      end
    end
    sh_seen++;
  endtask

  task automatic check_proj(proj_t item);
    int g = item_index(proj_seen);
    int v = proj_seen % num_views;
    proj_s want;
    real mean_tol;
    if ((item.idx != g) || (item.view != v)) begin
      fail($sformatf("proj order: got %0d/%0d want %0d/%0d", item.idx, item.view, g, v));
      return;
    end
    if (item.last != (proj_seen == num_gauss * num_views - 1)) fail("proj last flag");
    want = project_ref(job, scene[g], v);
    if (!scene[g].nonfinite && (item.depth != want.depth)) begin
      fail($sformatf("proj %0d/%0d depth %h want %h", g, v, item.depth, want.depth));
    end
    cull_count[item.cull]++;
    if (item.cull != want.cull) begin
      if (reason_ambiguous(want, item.cull)) begin
        ambiguous++;
        if (verbose) begin
          $display("near a threshold: %0d/%0d cull %s, reference %s", g, v, item.cull.name(),
                   want.cull.name());
        end
      end else begin
        fail($sformatf("proj %0d/%0d cull %s want %s", g, v, item.cull.name(), want.cull.name()));
      end
      return;
    end
    if (item.cull != CullNone) return;
    if (item.opacity != real_to_f32(want.opacity)) fail("proj opacity");
    mean_tol = MeanTol + MeanRelTol * (abs_r(want.u) + abs_r(want.v));
    if (abs_r(f32_to_real(item.mean_x) - want.u) > worst_mean)
      worst_mean = abs_r(f32_to_real(item.mean_x) - want.u);
    if (abs_r(f32_to_real(item.mean_y) - want.v) > worst_mean)
      worst_mean = abs_r(f32_to_real(item.mean_y) - want.v);
    if ((abs_r(
            f32_to_real(item.mean_x) - want.u
        ) > mean_tol) || (abs_r(
            f32_to_real(item.mean_y) - want.v
        ) > mean_tol)) begin
      fail($sformatf(
           "proj %0d/%0d mean %f %f want %f %f",
           g,
           v,
           f32_to_real(
               item.mean_x
           ),
           f32_to_real(
               item.mean_y
           ),
           want.u,
           want.v
           ));
    end
    if (rel_err(f32_to_real(item.conic_a), want.conic_a) > worst_conic_a)
      worst_conic_a = rel_err(f32_to_real(item.conic_a), want.conic_a);
    if (rel_err(f32_to_real(item.conic_e), want.conic_e) > worst_conic_e)
      worst_conic_e = rel_err(f32_to_real(item.conic_e), want.conic_e);
    if (abs_r(
            f32_to_real(item.conic_r) - want.conic_r
        ) / ((abs_r(
            want.conic_r
        ) > 1.0) ? abs_r(
            want.conic_r
        ) : 1.0) > worst_conic_r)
      worst_conic_r = abs_r(
          f32_to_real(item.conic_r) - want.conic_r
      ) / ((abs_r(
          want.conic_r
      ) > 1.0) ? abs_r(
          want.conic_r
      ) : 1.0);
    if ((rel_err(
            f32_to_real(item.conic_a), want.conic_a
        ) > ConicTol) || (rel_err(
            f32_to_real(item.conic_e), want.conic_e
        ) > ConicTol) || (abs_r(
            f32_to_real(item.conic_r) - want.conic_r
        ) > ConicRTol * ((abs_r(
            want.conic_r
        ) > 1.0) ? abs_r(
            want.conic_r
        ) : 1.0))) begin
      fail($sformatf(
           "proj %0d/%0d conic %g %g %g want %g %g %g",
           g,
           v,
           f32_to_real(
               item.conic_a
           ),
           f32_to_real(
               item.conic_r
           ),
           f32_to_real(
               item.conic_e
           ),
           want.conic_a,
           want.conic_r,
           want.conic_e
           ));
    end
    if (((int'(item.radius) - want.radius) > worst_radius) ||
        ((want.radius - int'(item.radius)) > worst_radius)) begin
      worst_radius = (int'(item.radius) > want.radius) ? int'(item.radius) - want.radius :
          want.radius - int'(item.radius);
    end
    if ((int'(item.radius) > want.radius + 1) || (int'(item.radius) < want.radius - 1)) begin
      fail($sformatf("proj %0d/%0d radius %0d want %0d", g, v, item.radius, want.radius));
    end
  endtask

  task automatic check_color(color_t item);
    int g = item_index(color_seen);
    int v = color_seen % num_views;
    real want[3];
    if ((item.idx != g) || (item.view != v)) begin
      fail($sformatf("color order: got %0d/%0d want %0d/%0d", item.idx, item.view, g, v));
      return;
    end
    if (item.last != (color_seen == num_gauss * num_views - 1)) fail("color last flag");
    if (scene[g].nonfinite) return;
    color_ref(job, scene[g], v, want);
    for (int c = 0; c < 3; c++) begin
      if (abs_r(f32_to_real(item.rgb[c]) - want[c]) > worst_color)
        worst_color = abs_r(f32_to_real(item.rgb[c]) - want[c]);
      if (abs_r(f32_to_real(item.rgb[c]) - want[c]) > ColorTol) begin
        fail($sformatf(
             "color %0d/%0d channel %0d: %f want %f", g, v, c, f32_to_real(item.rgb[c]), want[c]));
      end
    end
  endtask

  // SCENE GENERATION
  function automatic real uniform(real lo, real hi);
    return lo + (hi - lo) * (real'($urandom) / 4294967296.0);
  endfunction

  function automatic real gaussian();
    real u1 = uniform(1.0e-9, 1.0);
    real u2 = uniform(0.0, 1.0);
    return $sqrt(-2.0 * $ln(u1)) * $cos(6.283185307179586 * u2);
  endfunction

  typedef enum int {
    KindPlain,
    KindNear,
    KindNeedle,
    KindGuard,
    KindOffscreen,
    KindNonFinite,
    KindBehind,
    KindTiny,
    KindHuge,
    KindLowAlpha,
    KindFlat,
    KindTinyRotation,
    NumKinds
  } kind_e;

  function automatic void make_gauss(int kind, output real value[59]);
    real z, half_w, half_h, fx, angle, s_big, s_small;
    int choice;
    fx = f32_to_real(job.view[0].fx);
    half_w = real'(job.width) / 2.0 / fx;
    half_h = real'(job.height) / 2.0 / fx;
    z = uniform(1.0, 10.0);
    value[2] = z;
    value[0] = uniform(-1.2, 1.2) * half_w * z;
    value[1] = uniform(-1.2, 1.2) * half_h * z;
    for (int i = 0; i < 3; i++) value[3+i] = $exp(uniform($ln(0.005), $ln(0.3)));
    for (int i = 0; i < 4; i++) value[6+i] = gaussian() * uniform(0.5, 2.0);
    value[10] = uniform(0.02, 1.0);
    for (int k = 0; k < 48; k++) value[11+k] = (k < 3) ? uniform(-0.3, 0.3) : uniform(-0.1, 0.1);
    unique case (kind)
      KindNear: begin
        value[2] = uniform(0.15, 0.5);
        value[0] = uniform(-0.5, 0.5) * half_w * value[2];
        value[1] = uniform(-0.5, 0.5) * half_h * value[2];
        for (int i = 0; i < 3; i++) value[3+i] = uniform(0.05, 0.4);
      end
      KindNeedle: begin
        // eigenvalues about 90,000 and 0.5 px^2 in the image at an angle near 45 degrees
        z = uniform(3.0, 8.0);
        value[2] = z;
        value[0] = uniform(-0.2, 0.2) * half_w * z;
        value[1] = uniform(-0.2, 0.2) * half_h * z;
        s_big = $sqrt(uniform(20000.0, 90000.0)) * z / fx;
        s_small = $sqrt(0.2) * z / fx;
        value[3] = s_big;
        value[4] = s_small;
        value[5] = s_small * uniform(0.5, 2.0);
        angle = uniform(40.0, 50.0) * 3.141592653589793 / 180.0;
        value[6] = $cos(angle / 2.0);
        value[7] = 0.0;
        value[8] = uniform(-0.01, 0.01);
        value[9] = $sin(angle / 2.0);
      end
      KindGuard: begin
        value[0] = (($urandom_range(1) == 1) ? 1.0 : -1.0) * uniform(1.8, 4.0) * half_w * z;
      end
      KindOffscreen: begin
        value[0] = -(half_w * z) - uniform(5.0, 60.0) * z / fx;
        for (int i = 0; i < 3; i++) value[3+i] = uniform(0.002, 0.01) * z;
      end
      KindNonFinite: begin
        choice = $urandom_range(5);
        unique case (choice)
          0: value[$urandom_range(10)] = 1.0 / 0.0;
          1: value[$urandom_range(10)] = -1.0 / 0.0;
          2: value[11+$urandom_range(2)] = 1.0 / 0.0;
          3: for (int i = 0; i < 4; i++) value[6+i] = 0.0;
          4: value[10+3*((int'(job.sh_degree)+1)*(int'(job.sh_degree)+1))] = -1.0 / 0.0;
          default: value[11+3*((int'(job.sh_degree)+1)*(int'(job.sh_degree)+1))] = 1.0 / 0.0;
        endcase
      end
      KindBehind: value[2] = -uniform(0.1, 5.0);
      KindTiny: for (int i = 0; i < 3; i++) value[3+i] = uniform(1.0e-4, 1.0e-3);
      KindHuge: begin
        value[2] = uniform(1.0, 3.0);
        value[0] = 0.0;
        value[1] = 0.0;
        for (int i = 0; i < 3; i++) value[3+i] = uniform(3.0, 6.0);
      end
      KindLowAlpha: value[10] = uniform(0.0, 2.0 / 255.0);
      KindTinyRotation: begin
        // components whose squares underflow or overflow binary32, or all in the lowest binade
        choice = $urandom_range(2);
        unique case (choice)
          0: for (int i = 0; i < 4; i++) value[6+i] = uniform(-1.9, 1.9) * (2.0 ** -64);
          1: begin
            for (int i = 0; i < 4; i++) begin
              value[6+i] = uniform(-1.9, 1.9) *
                  (($urandom_range(1) == 1) ? (2.0 ** -64) : (2.0 ** 70));
            end
          end
          default: begin
            for (int i = 0; i < 4; i++) begin
              value[6+i] = (($urandom_range(1) == 1) ? 1.0 : -1.0) * uniform(1.0, 1.99) *
                  (2.0 ** -126);
            end
          end
        endcase
      end
      KindFlat: begin
        value[4] = 0.0;
        value[5] = 0.0;
      end
      default: ;
    endcase
  endfunction

  int force_kind = -1;

  // A zero or subnormal component reads as zero
  function automatic bit rotation_is_zero(int g);
    for (int i = 0; i < 4; i++) begin
      if (expected_field(g, 6 + i) [30:23] != 8'd0) return 1'b0;
    end
    return 1'b1;
  endfunction

  task automatic build_scene(int n, int special_pct);
    real value[59];
    int  kind;
    bit  bad;
    int  used;
    num_gauss = n;
    job.gauss_count = GaussCntW'(n);
    nonfinite_expected = 0;
    memory.delete();
    used = 11 + 3 * (int'(job.sh_degree) + 1) * (int'(job.sh_degree) + 1);
    for (int g = 0; g < n; g++) begin
      kind = ($urandom_range(99) < special_pct) ? 1 + $urandom_range(NumKinds - 2) : KindPlain;
      if (force_kind >= 0) kind = force_kind;
      make_gauss(kind, value);
      bad = 1'b0;
      for (int f = 0; f < 59; f++) begin
        if (job.rec_fmt == RecFp32) begin
          field_bits[g][f] = (f < 23) ? real_to_f32(value[f]) : 32'd0;
          if (f < 23) value[f] = f32_to_real(field_bits[g][f]);
        end else begin
          field_bits[g][f] = {16'd0, real_to_f16(value[f])};
          value[f] = f16_to_real(field_bits[g][f][15:0]);
        end
        if ((f < used) && ((job.rec_fmt == RecFp16) || (f < 23)) && !is_finite(value[f])) begin
          bad = 1'b1;
        end
      end
      if (rotation_is_zero(g)) bad = 1'b1;
      for (int i = 0; i < 3; i++) scene[g].pos[i] = value[i];
      for (int i = 0; i < 3; i++) scene[g].scale[i] = value[3+i];
      for (int i = 0; i < 4; i++) scene[g].rot[i] = value[6+i];
      scene[g].opacity = value[10];
      for (int k = 0; k < 48; k++) scene[g].sh[k] = value[11+k];
      scene[g].nonfinite = bad;
      if (bad) nonfinite_expected++;
      // record bytes, little-endian
      for (int f = 0; f < 59; f++) begin
        if (job.rec_fmt == RecFp32) begin
          if (f < 23) begin
            for (int b = 0; b < 4; b++) begin
              memory[job.scene_base+128*g+4*f+b] = field_bits[g][f][8*b+:8];
            end
          end
        end else begin
          for (int b = 0; b < 2; b++) begin
            memory[job.scene_base+128*g+2*f+b] = field_bits[g][f][8*b+:8];
          end
        end
      end
    end
    scene_end = job.scene_base + 128 * n;
  endtask

  // Direct items as fetch would issue them
  task automatic queue_direct_items();
    gauss_geo_t geo_item;
    gauss_sh_t  sh_item;
    for (int g = 0; g < num_gauss; g++) begin
      for (int v = 0; v < num_views; v++) begin
        geo_item.idx = g;
        geo_item.view = v;
        geo_item.last = (g == num_gauss - 1) && (v == num_views - 1);
        geo_item.nonfinite = scene[g].nonfinite;
        for (int c = 0; c < 3; c++) geo_item.pos[c] = expected_field(g, c);
        for (int c = 0; c < 3; c++) geo_item.scale[c] = expected_field(g, 3 + c);
        for (int c = 0; c < 4; c++) geo_item.rot[c] = expected_field(g, 6 + c);
        geo_item.opacity = expected_field(g, 10);
        sh_item.idx = g;
        sh_item.view = v;
        sh_item.last = geo_item.last;
        sh_item.nonfinite = geo_item.nonfinite;
        sh_item.pos = geo_item.pos;
        for (int k = 0; k < 48; k++) sh_item.sh[k] = expected_field(g, 11 + k);
        geo_items.push_back(geo_item);
        sh_items.push_back(sh_item);
      end
    end
  endtask

  // JOB SETUP
  function automatic logic [31:0] f(real value);
    return real_to_f32(value);
  endfunction

  task automatic setup_job(int views, rec_fmt_e fmt, int degree, int width, int height,
                           longint base);
    real yaw;
    job = '0;
    job.tag = 16'h1;
    job.scene_base = base;
    job.view_count = 2'(views);
    job.rec_fmt = fmt;
    job.sh_degree = 2'(degree);
    job.width = ViewDimW'(width);
    job.height = ViewDimW'(height);
    job.dilation = f(0.3);
    job.k_sigma = f(3.0);
    job.alpha_cap = f(0.99);
    job.alpha_min = f(1.0 / 255.0);
    job.t_term = f(1.0e-4);
    job.near_plane = f(0.2);
    job.guard_band = f(256.0);
    job.plane_en = 4'b0001;
    job.planes[0] = {f(3.0), f(0.0), f(0.0), f(1.0)};  // x >= -3 kept
    job.planes[1] = {f(-1.0), f(0.0), f(0.0), f(0.0)};  // disabled
    for (int v = 0; v < 2; v++) begin
      yaw = (v == 0) ? 0.0 : 0.03;
      job.view[v].view_matrix[0] = f($cos(yaw));
      job.view[v].view_matrix[1] = f(0.0);
      job.view[v].view_matrix[2] = f(-$sin(yaw));
      job.view[v].view_matrix[3] = f((v == 0) ? 0.0 : -0.064);
      job.view[v].view_matrix[4] = f(0.0);
      job.view[v].view_matrix[5] = f(1.0);
      job.view[v].view_matrix[6] = f(0.0);
      job.view[v].view_matrix[7] = f((v == 0) ? 0.0 : 0.01);
      job.view[v].view_matrix[8] = f($sin(yaw));
      job.view[v].view_matrix[9] = f(0.0);
      job.view[v].view_matrix[10] = f($cos(yaw));
      job.view[v].view_matrix[11] = f((v == 0) ? 0.0 : 0.02);
      job.view[v].fx = f(real'(width));
      job.view[v].fy = f(real'(width));
      job.view[v].cx = f(real'(width) / 2.0);
      job.view[v].cy = f(real'(height) / 2.0);
    end
    num_views = views;
  endtask

  task automatic reset_counters();
    proj_seen = 0;
    color_seen = 0;
    geo_seen = 0;
    sh_seen = 0;
    ambiguous = 0;
    perf_proj_count = 0;
    perf_cull_count = 0;
    perf_nonfinite_count = 0;
    first_accept_cycle = -1;
    first_proj_cycle = -1;
    last_proj_cycle = -1;
    geo_stalls = 0;
    sh_stalls = 0;
    first_sh_cycle = -1;
    first_color_cycle = -1;
    last_color_cycle = -1;
    first_beat_cycle = -1;
    first_geo_cycle = -1;
    beats_sent = 0;
    max_in_flight = 0;
    for (int i = 0; i < 8; i++) cull_count[i] = 0;
  endtask

  task automatic start_job();
    @(posedge clk);
    job_start <= 1'b1;
    @(posedge clk);
    job_start <= 1'b0;
  endtask

  task automatic wait_idle();
    int quiet = 0;
    while (quiet < 4) begin
      @(posedge clk);
      quiet = (fetch_idle && project_idle && sh_idle) ? quiet + 1 : 0;
    end
  endtask

  // Runs one job to its end and checks the counts
  task automatic run_job(string name, bit use_direct);
    int total;
    int culled;
    reset_counters();
    total = num_gauss * num_views;
    job_name = name;
    start_job();
    direct = use_direct;
    if (use_direct) queue_direct_items();
    while ((proj_seen < total) || (color_seen < total)) @(posedge clk);
    wait_idle();
    direct = 1'b0;
    culled = total - cull_count[CullNone];
    if (perf_proj_count != total) fail($sformatf("%s: perf_proj %0d", name, perf_proj_count));
    if (perf_cull_count != culled) fail($sformatf("%s: perf_cull %0d", name, perf_cull_count));
    if (perf_nonfinite_count != nonfinite_expected) begin
      fail($sformatf(
           "%s: perf_nonfinite %0d want %0d", name, perf_nonfinite_count, nonfinite_expected));
    end
    $display(
        "%s: %0d Gaussian-views, culled %0d (nonfinite %0d plane %0d near %0d guard %0d det %0d alpha %0d offscreen %0d), %0d near a threshold, %0d cycles from first input to last output",
        name, total, culled, cull_count[CullNonFinite], cull_count[CullPlane],
        cull_count[CullNear], cull_count[CullGuard], cull_count[CullDet], cull_count[CullAlpha],
        cull_count[CullOffscreen], ambiguous, last_proj_cycle - first_accept_cycle + 1);
  endtask

  // Flush in mid-job, with one error beat, then check that every unit drains
  task automatic run_flush_job();
    int wait_cycles;
    reset_counters();
    err_beat_at = 40;
    start_job();
    while (beats_sent <= err_beat_at) @(posedge clk);
    check_outputs = 1'b0;
    repeat (3) @(posedge clk);
    job_flush <= 1'b1;
    wait_cycles = 0;
    while (!(fetch_idle && project_idle && sh_idle) || (mem_queue.size() != 0)) begin
      @(posedge clk);
      wait_cycles++;
    end
    if (proj_valid || color_valid) fail("output valid while flushed");
    repeat (3) @(posedge clk);
    job_flush <= 1'b0;
    err_beat_at   = -1;
    check_outputs = 1'b1;
    $display("flush: drained to idle in %0d cycles with %0d beats returned", wait_cycles,
             beats_sent);
  endtask

  // Reset in mid-job, then a job that starts in the first cycle after reset
  task automatic run_reset_job();
    reset_counters();
    check_outputs = 1'b0;
    start_job();
    while (proj_seen < 50) @(posedge clk);
    rst_n <= 1'b0;
    repeat (2) @(posedge clk);
    if (!(fetch_idle && project_idle && sh_idle) || proj_valid || color_valid || rd_req_valid ||
        geo_valid || sh_valid) begin
      fail("state left over in reset");
    end
    rst_n <= 1'b1;
    check_outputs = 1'b1;
    $display("reset: taken in mid-job after %0d outputs", proj_seen);
  endtask

  // WATCHDOG
  always @(posedge clk) begin
    if (cycle > WatchdogCycles) begin
      $fatal(1,
             "watchdog: no finish after %0d cycles (outputs %0d %0d, beats %0d, reads queued %0d)",
             cycle, proj_seen, color_seen, beats_sent, mem_queue.size());
    end
  end

  // TEST SEQUENCE
  initial begin
    string mode;
    if (!$value$plusargs("mode=%s", mode)) mode = "all";
    verbose = $test$plusargs("verbose");
    worst_mean = 0.0;
    worst_conic_a = 0.0;
    worst_conic_e = 0.0;
    worst_conic_r = 0.0;
    worst_color = 0.0;
    worst_radius = 0;
    job = '0;
    cycle = -1;
    rst_n = 1'b0;
    drive_geo_valid = 1'b0;
    drive_sh_valid = 1'b0;
    beat_pos = 0;
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    repeat (5) @(posedge clk);

    // throughput with no backpressure, one and two views
    proj_ready_pct  = 100;
    color_ready_pct = 100;
    setup_job(1, RecFp16, ShDegreeMax, 256, 256, 40'h1000);
    build_scene(600, 0);
    run_job("direct, one view", 1'b1);
    if ((geo_stalls != 0) || (sh_stalls != 0)) begin
      fail($sformatf("inputs refused: projection %0d, SH %0d", geo_stalls, sh_stalls));
    end
    $display("rate: projection took 600 Gaussian-views in %0d cycles, latency %0d cycles",
             last_proj_cycle - first_accept_cycle + 1, first_proj_cycle - first_accept_cycle);
    $display("rate: SH took 600 Gaussian-views in %0d cycles, latency %0d cycles",
             last_color_cycle - first_sh_cycle + 1, first_color_cycle - first_sh_cycle);
    if ((last_proj_cycle - first_accept_cycle) != 599 + (first_proj_cycle - first_accept_cycle)) begin
      fail("projection below one Gaussian-view per clock");
    end
    if ((last_color_cycle - first_sh_cycle) != 599 + (first_color_cycle - first_sh_cycle)) begin
      fail("SH below one Gaussian-view per clock");
    end

    setup_job(2, RecFp16, ShDegreeMax, 256, 256, 40'h1000);
    build_scene(300, 30);
    run_job("direct, two views, corner cases", 1'b1);
    if ((geo_stalls != 0) || (sh_stalls != 0)) begin
      fail($sformatf("inputs refused: projection %0d, SH %0d", geo_stalls, sh_stalls));
    end

    // fetch rate with the measured scene's memory latency and no backpressure
    req_ready_pct = 100;
    beat_valid_pct = 100;
    latency_min = 150;
    latency_max = 150;
    setup_job(2, RecFp16, ShDegreeMax, 256, 256, 40'h8_0000);
    build_scene(500, 10);
    run_job("fetch rate, two views", 1'b0);
    $display(
        "rate: fetch issued 1000 Gaussian-views in %0d cycles after the first beat, first view %0d cycles after it, %0d reads in flight at most",
        last_proj_cycle - first_beat_cycle + 1 - (first_proj_cycle - first_geo_cycle),
        first_geo_cycle - first_beat_cycle, max_in_flight);
    if ((last_proj_cycle - first_beat_cycle + 1 - (first_proj_cycle - first_geo_cycle)) > 1010) begin
      fail("fetch below one Gaussian-view per clock");
    end
    req_ready_pct = 70;
    beat_valid_pct = 80;
    latency_min = 4;
    latency_max = 60;

    // needle-thin splats and splats straddling the near plane, every one of them
    setup_job(2, RecFp16, ShDegreeMax, 256, 256, 40'h1000);
    force_kind = KindNeedle;
    build_scene(200, 0);
    run_job("direct, needles", 1'b1);
    if (cull_count[CullNone] < 300) fail("needles culled");
    force_kind = KindNear;
    build_scene(200, 0);
    run_job("direct, near plane", 1'b1);
    force_kind = -1;

    if (mode != "direct") begin
      // fetch path, unaligned start, random memory latency and output backpressure
      proj_ready_pct  = 60;
      color_ready_pct = 75;
      setup_job(2, RecFp16, ShDegreeMax, 256, 256, 40'h2_0040);
      build_scene(400, 40);
      run_job("fetch FP16, two views", 1'b0);

      setup_job(1, RecFp32, (ShDegreeMax > 0) ? 1 : 0, 640, 480, 40'h10_0000);
      build_scene(250, 40);
      run_job("fetch FP32, one view", 1'b0);

      proj_ready_pct  = 100;
      color_ready_pct = 100;
      for (int d = 0; d <= ShDegreeMax; d++) begin
        setup_job(2, RecFp16, d, 320, 200, 40'h40_0040 + 40'(128 * d));
        build_scene(120, 20);
        run_job($sformatf("fetch FP16, SH degree %0d", d), 1'b0);
      end

      // no dilation, so line-shaped splats have a zero determinant
      setup_job(2, RecFp16, ShDegreeMax, 256, 256, 40'h5_0000);
      job.dilation = f(0.0);
      build_scene(200, 60);
      run_job("fetch FP16, no dilation", 1'b0);
      if (cull_count[CullDet] == 0) fail("no determinant cull seen");

      // the least dilation a job may have, where flat splats have conics near 2^10
      setup_job(2, RecFp16, ShDegreeMax, 256, 256, 40'h5_8000);
      job.dilation = 32'h3A80_0000;
      build_scene(200, 60);
      run_job("fetch FP16, dilation 2^-10", 1'b0);

      // flush with an error beat, then a normal job
      setup_job(2, RecFp16, ShDegreeMax, 256, 256, 40'h3_0000);
      build_scene(800, 10);
      run_flush_job();
      build_scene(100, 20);
      run_job("after flush", 1'b0);

      setup_job(2, RecFp16, ShDegreeMax, 256, 256, 40'h6_0000);
      build_scene(400, 10);
      run_reset_job();
      build_scene(100, 20);
      run_job("after reset", 1'b0);
    end

    $display("worst errors: mean %g px, conic a %g, e %g, r %g, radius %0d, color %g", worst_mean,
             worst_conic_a, worst_conic_e, worst_conic_r, worst_radius, worst_color);
    if (errors == 0) begin
      $display("tb_front: PASS (ShDegreeMax %0d)", ShDegreeMax);
    end else begin
      $fatal(1, "tb_front: FAIL with %0d errors", errors);
    end
    $finish;
  end

endmodule

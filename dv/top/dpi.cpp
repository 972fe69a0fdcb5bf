#include <algorithm>
#include <cmath>
#include <cstdint>
#include <cstdio>
#include <cstring>
#include <map>
#include <string>
#include <vector>

#include "axi_mem.h"
#include "dgs_model.h"
#include "dgs_regs.h"
#include "dgs_scene.h"

// DPI-C argument types of IEEE 1800 Annex H, spelled out so that no simulator header is needed
typedef uint8_t svBit;
typedef uint32_t svBitVecVal;

namespace {

using dgs_tb::AxiMem;

// BUILD AND SCENE

struct Build {
  uint32_t lanes = 256;
  uint32_t sort_entries = 4096;
  uint32_t sh_degree_max = 3;
};

struct Region {
  uint64_t lo;
  uint64_t hi;
  bool contains(uint64_t addr) const { return addr >= lo && addr < hi; }
};

struct Plane {
  uint32_t view;
  const char* name;
  uint64_t base;
  uint32_t stride;
  uint32_t bytes_per_pixel;
  uint32_t width;
  uint32_t height;
  bool pixel(uint64_t addr) const {
    if (addr < base) return false;
    const uint64_t offset = addr - base;
    return offset / stride < height && offset % stride < uint64_t(width) * bytes_per_pixel;
  }
  uint64_t end() const { return base + uint64_t(height - 1) * stride + uint64_t(width) * bytes_per_pixel; }
};

struct Job {
  uint32_t id;
  dgs::RegMap regs;
  dgs::JobParams params;
  dgs::ModelResult model;
  bool valid;
  std::vector<Region> scratch;
  std::vector<Plane> planes;
  // accuracy of the last check, per kind: 0 color, 1 depth, 2 transmittance
  double within[3] = {100.0, 100.0, 100.0};
  int max_diff[3] = {0, 0, 0};
  uint64_t samples[3] = {0, 0, 0};
};

constexpr uint8_t kFill = 0xA5;
constexpr uint32_t kRec2dBytes = 32;
constexpr uint64_t kGuardBytes = 256;

AxiMem mem;
Build build;
dgs::Scene scene;
dgs::ReadFn scene_reader;
bool scene_open = false;
std::vector<Region> scene_regions;
dgs::RegMap shadow;
std::vector<Job> jobs;
size_t batch_first = 0;


bool in_scene(uint64_t addr) {
  for (const Region& r : scene_regions) {
    if (r.contains(addr)) return true;
  }
  return false;
}

bool is_staging(uint32_t offset) { return offset >= 0x100 && offset < 0x300; }

void describe_planes(Job& job) {
  const dgs::JobParams& p = job.params;
  for (uint32_t v = 0; v < p.views && v < 2; ++v) {
    const dgs::ViewParams& view = p.view[v];
    if (p.color_en) {
      job.planes.push_back(Plane{v, "color", view.color_base, view.color_stride,
                                 p.out_fp16 ? 8u : 4u, p.width, p.height});
    }
    if (p.depth_en) {
      job.planes.push_back(Plane{v, "depth", view.depth_base, view.depth_stride, 4u, p.width,
                                 p.height});
    }
    if (p.trans_en) {
      job.planes.push_back(Plane{v, "trans", view.trans_base, view.trans_stride, 4u, p.width,
                                 p.height});
    }
    job.scratch.push_back(
        Region{view.rec2d_base, view.rec2d_base + uint64_t(kRec2dBytes) * p.gauss_count});
  }
  job.scratch.push_back(Region{p.keybuf_base, p.keybuf_base + p.keybuf_size});
  job.scratch.push_back(Region{p.spill_base, p.spill_base + p.spill_size});
}

bool protected_byte(uint64_t addr) {
  if (in_scene(addr)) return true;
  for (size_t j = batch_first; j < jobs.size(); ++j) {
    for (const Region& r : jobs[j].scratch) {
      if (r.contains(addr)) return true;
    }
    for (const Plane& plane : jobs[j].planes) {
      if (plane.pixel(addr)) return true;
    }
  }
  return false;
}

// Guard bytes of a plane: before the base, row padding and after the end
template <typename Visit>
void for_each_guard(const Plane& plane, Visit visit) {
  const uint64_t lo = plane.base >= kGuardBytes ? plane.base - kGuardBytes : 0;
  const uint64_t hi = plane.end() + kGuardBytes;
  for (uint64_t addr = lo; addr < hi; ++addr) {
    if (!plane.pixel(addr)) visit(addr);
  }
}

// ULPS

int fp16_ulps(uint16_t a, uint16_t b) {
  const bool nan_a = (a & 0x7C00u) == 0x7C00u && (a & 0x3FFu);
  const bool nan_b = (b & 0x7C00u) == 0x7C00u && (b & 0x3FFu);
  if (nan_a || nan_b) return (nan_a && nan_b) ? 0 : 1 << 16;
  auto ordered = [](uint16_t h) { return (h & 0x8000u) ? -int(h & 0x7FFFu) : int(h); };
  return std::abs(ordered(a) - ordered(b));
}

uint16_t read16(uint64_t addr) { return uint16_t(mem.read_byte(addr) | mem.read_byte(addr + 1) << 8); }

uint32_t read32(uint64_t addr) {
  return uint32_t(read16(addr)) | uint32_t(read16(addr + 2)) << 16;
}

double fp32_value(uint32_t bits) {
  float f;
  std::memcpy(&f, &bits, 4);
  return double(f);
}

// Binary32 plane tolerances of the accuracy targets, from the alpha error budget per splat
constexpr double kAlphaBudget = 1.1e-3;
constexpr double kTransRounding = 1.2e-5;
constexpr double kDepthRounding = 0x1.0p-16;
constexpr double kTransHard = 1.0 / 32;

double trans_tolerance(double trans) { return kAlphaBudget * (1.0 - trans) + kTransRounding; }

double depth_tolerance(double depth, double depth_far) {
  return 3 * kAlphaBudget * depth_far + kDepthRounding * depth;
}

uint32_t fp32_bits(double value) {
  const float f = float(value);
  uint32_t bits;
  std::memcpy(&bits, &f, 4);
  return bits;
}

struct Tally {
  uint64_t samples = 0;
  uint64_t within = 0;
  uint64_t beyond_hard = 0;
  int max_diff = 0;
  int printed = 0;
};

// Pixels x0 to x1 - 1 of rows y0 to y1 - 1
struct Window {
  uint32_t x0, y0, x1, y1;
};

// Compares one plane with the model, tolerance in LSB for RGBA8, in binary16 ulps for FP16
// and in whole plane tolerances for depth and transmittance
void compare_plane(const Job& job, const Plane& plane, Tally& tally, int tolerance, int hard,
                   Window window = Window{0, 0, ~0u, ~0u}) {
  const dgs::ViewResult& expect = job.model.view[plane.view];
  const bool color = std::strcmp(plane.name, "color") == 0;
  const bool fp16 = color && plane.bytes_per_pixel == 8;
  const uint32_t channels = color ? 4 : 1;
  for (uint32_t y = window.y0; y < std::min(plane.height, window.y1); ++y) {
    for (uint32_t x = window.x0; x < std::min(plane.width, window.x1); ++x) {
      const uint64_t pixel = plane.base + uint64_t(y) * plane.stride + uint64_t(x) * plane.bytes_per_pixel;
      for (uint32_t c = 0; c < channels; ++c) {
        const size_t index = size_t(y) * plane.width + x;
        double model;
        int diff;
        uint32_t seen;
        uint32_t wanted;
        if (color && !fp16) {
          model = expect.color[index * 4 + c];
          seen = mem.read_byte(pixel + c);
          wanted = dgs::encode_rgba8(model);
          diff = std::abs(int(seen) - int(wanted));
        } else if (fp16) {
          model = expect.color[index * 4 + c];
          seen = read16(pixel + 2 * c);
          wanted = dgs::encode_fp16(model);
          diff = fp16_ulps(uint16_t(seen), uint16_t(wanted));
        } else {
          const bool depth = std::strcmp(plane.name, "depth") == 0;
          model = depth ? expect.depth[index] : expect.trans[index];
          const uint32_t bits = read32(pixel);
          seen = bits;
          wanted = fp32_bits(model);
          const double error = std::fabs(fp32_value(bits) - model);
          const double allowed =
              depth ? depth_tolerance(model, expect.depth_far[index]) : trans_tolerance(model);
          // diff counts whole tolerances, so 1 is within and a NaN is far outside
          const double ratio = error == 0.0 ? 0.0 : error / allowed;
          diff = ratio <= 1.0  ? (error == 0.0 ? 0 : 1)
                 : ratio < 1e6 ? int(std::ceil(ratio))
                               : 1 << 20;
          if (!depth && !(error <= kTransHard)) diff = std::max(diff, hard + 1);
        }
        ++tally.samples;
        if (diff <= tolerance) ++tally.within;
        if (diff > hard) ++tally.beyond_hard;
        tally.max_diff = std::max(tally.max_diff, diff);
        if (diff > tolerance && tally.printed < 8) {
          ++tally.printed;
          std::printf(
              "MISMATCH job %u view %u %s tile (%u,%u) pixel (%u,%u) channel %u: model %.6f "
              "expected 0x%x seen 0x%x diff %d\n",
              job.id, plane.view, plane.name, x / 16, y / 16, x % 16, y % 16, c, model, wanted, seen,
              diff);
        }
      }
    }
  }
}

Job* find_job(int id) {
  if (id < 0 || size_t(id) >= jobs.size()) return nullptr;
  return &jobs[size_t(id)];
}

// Tolerance and hard limit of a plane kind: 0 color, 1 depth, 2 transmittance
int kind_of(const Plane& plane) {
  return std::strcmp(plane.name, "color") == 0 ? 0 : std::strcmp(plane.name, "depth") == 0 ? 1 : 2;
}

void plane_limits(const Job& job, int kind, int* tolerance, int* hard) {
  const bool rgba8 = kind == 0 && !job.params.out_fp16;
  *tolerance = rgba8 ? 1 : kind == 0 ? 2 : 1;
  *hard = rgba8 ? 4 : kind == 2 ? 1 << 19 : 1 << 20;
}

}  // namespace

extern "C" {

// MEMORY MODEL

void tb_mem_config(int seed, int read_min, int read_max, int write_min, int write_max,
                   int aw_stall_pct, int w_stall_pct, int ar_stall_pct, int r_gap_pct,
                   int b_gap_pct, int reorder, int interleave) {
  dgs_tb::AxiMemConfig config;
  config.seed = uint32_t(seed);
  config.read_latency_min = uint32_t(read_min);
  config.read_latency_max = uint32_t(read_max);
  config.write_latency_min = uint32_t(write_min);
  config.write_latency_max = uint32_t(write_max);
  config.aw_stall = aw_stall_pct / 100.0;
  config.w_stall = w_stall_pct / 100.0;
  config.ar_stall = ar_stall_pct / 100.0;
  config.r_gap = r_gap_pct / 100.0;
  config.b_gap = b_gap_pct / 100.0;
  config.reorder = reorder != 0;
  config.interleave = interleave != 0;
  mem.configure(config);
}

void tb_mem_inject(int enable, int64_t lo, int64_t hi, int on_read, int on_write, int resp,
                   int triggered, int64_t trigger_lo, int64_t trigger_hi) {
  dgs_tb::ErrorInjection inj;
  inj.enabled = enable != 0;
  inj.lo = uint64_t(lo);
  inj.hi = uint64_t(hi);
  inj.on_read = on_read != 0;
  inj.on_write = on_write != 0;
  inj.resp = uint32_t(resp);
  inj.triggered_by_write = triggered != 0;
  inj.trigger_lo = uint64_t(trigger_lo);
  inj.trigger_hi = uint64_t(trigger_hi);
  mem.injection() = inj;
}

void tb_mem_injection_result(int64_t* first_addr, int* first_write, int* taken) {
  *first_addr = int64_t(mem.injection().first_addr);
  *first_write = mem.injection().first_write;
  *taken = int(mem.injection().taken);
}

void tb_mem_step(svBit reset, svBit aw_valid, int aw_id, int64_t aw_addr, int aw_len,
                 int aw_size, int aw_burst, svBit w_valid, const svBitVecVal* w_data,
                 int64_t w_strb, svBit w_last, svBit b_ready, svBit ar_valid, int ar_id,
                 int64_t ar_addr, int ar_len, int ar_size, int ar_burst, svBit r_ready,
                 svBit* aw_ready, svBit* w_ready, svBit* ar_ready, svBit* b_valid, int* b_id,
                 int* b_resp, svBit* r_valid, int* r_id, svBitVecVal* r_data, int* r_resp,
                 svBit* r_last) {
  dgs_tb::AxiIn in;
  in.reset = reset;
  in.aw_valid = aw_valid;
  in.aw_id = uint32_t(aw_id);
  in.aw_addr = uint64_t(aw_addr);
  in.aw_len = uint32_t(aw_len);
  in.aw_size = uint32_t(aw_size);
  in.aw_burst = uint32_t(aw_burst);
  in.w_valid = w_valid;
  in.w_data = w_data;
  in.w_strb = uint64_t(w_strb);
  in.w_last = w_last;
  in.b_ready = b_ready;
  in.ar_valid = ar_valid;
  in.ar_id = uint32_t(ar_id);
  in.ar_addr = uint64_t(ar_addr);
  in.ar_len = uint32_t(ar_len);
  in.ar_size = uint32_t(ar_size);
  in.ar_burst = uint32_t(ar_burst);
  in.r_ready = r_ready;
  dgs_tb::AxiOut out;
  mem.step(in, out);
  *aw_ready = out.aw_ready;
  *w_ready = out.w_ready;
  *ar_ready = out.ar_ready;
  *b_valid = out.b_valid;
  *b_id = int(out.b_id);
  *b_resp = int(out.b_resp);
  *r_valid = out.r_valid;
  *r_id = int(out.r_id);
  for (unsigned k = 0; k < dgs_tb::kBeatBytes / 4; ++k) r_data[k] = out.r_data[k];
  *r_resp = int(out.r_resp);
  *r_last = out.r_last;
}

// Ready stalls that last up to run cycles once begun, on top of the last configuration
void tb_mem_stall_runs(int run) {
  dgs_tb::AxiMemConfig config = mem.config();
  config.stall_run = uint32_t(std::max(1, run));
  mem.configure(config);
}

void tb_mem_clear_stats() { mem.clear_stats(); }

void tb_mem_in_flight(int* reads, int* writes) {
  *reads = int(mem.stats().max_reads_in_flight);
  *writes = int(mem.stats().max_writes_in_flight);
}

int tb_mem_errors() { return int(mem.error_count()); }

void tb_mem_error_log_clear() { mem.clear_error_log(); }

int tb_mem_error_log_size() { return int(mem.error_log().size()); }

void tb_mem_error_log(int index, int64_t* addr, int* write) {
  const dgs_tb::TakenError& taken = mem.error_log().at(size_t(index));
  *addr = int64_t(taken.addr);
  *write = taken.write;
}

void tb_mem_poke(int64_t addr, int value) {
  const uint8_t byte = uint8_t(value);
  mem.write_bytes(uint64_t(addr), &byte, 1);
}

int tb_mem_idle() { return mem.idle(); }

void tb_mem_counts(int64_t* read_bursts, int64_t* write_bursts) {
  *read_bursts = int64_t(mem.stats().read_bursts);
  *write_bursts = int64_t(mem.stats().write_bursts);
}

void tb_mem_report() {
  const dgs_tb::AxiMemStats& s = mem.stats();
  std::printf(
      "MEMORY cycles %llu read bursts %llu (narrow %llu) beats %llu write bursts %llu beats %llu "
      "error responses %llu max reads in flight %u max writes in flight %u\n",
      (unsigned long long)s.cycles, (unsigned long long)s.read_bursts,
      (unsigned long long)s.narrow_reads, (unsigned long long)s.read_beats,
      (unsigned long long)s.write_bursts, (unsigned long long)s.write_beats,
      (unsigned long long)s.error_responses, s.max_reads_in_flight, s.max_writes_in_flight);
  std::fflush(stdout);
}

// BUILD, SCENE AND REGISTERS

void tb_set_build(int lanes, int sort_entries, int sh_degree_max) {
  build.lanes = uint32_t(lanes);
  build.sort_entries = uint32_t(sort_entries);
  build.sh_degree_max = uint32_t(sh_degree_max);
}

int tb_scene_open(const char* name, int seed, int variant) {
  const std::vector<std::string> names = dgs::scene_names();
  if (std::find(names.begin(), names.end(), std::string(name)) == names.end()) {
    std::printf("ERROR unknown scene %s; the model has:", name);
    for (const std::string& n : names) std::printf(" %s", n.c_str());
    std::printf("\n");
    return -1;
  }
  scene = dgs::make_scene(name, uint32_t(seed), uint32_t(variant));
  scene_reader = dgs::SceneMemory(scene).reader();
  scene_open = true;
  scene_regions.clear();
  for (const auto& region : scene.mem_init) {
    mem.write_bytes(region.first, region.second.data(), region.second.size());
    scene_regions.push_back(Region{region.first, region.first + region.second.size()});
  }
  std::printf("SCENE %s seed %d variant %d: %ux%u, %u views, %zu register writes\n", name, seed,
              variant, scene.width, scene.height, scene.views, scene.reg_writes.size());
  return 0;
}

int tb_scene_reg_count() { return scene_open ? int(scene.reg_writes.size()) : 0; }

void tb_scene_reg(int index, int* offset, int* value) {
  const auto& write = scene.reg_writes.at(size_t(index));
  *offset = int(write.first);
  *value = int(write.second);
}

int64_t tb_scene_span() {
  // Jobs that share a batch move their planes by multiples of this span
  const uint64_t step = 1ull << 20;
  return int64_t((scene.mem_bytes + kGuardBytes + step - 1) / step * step);
}

void tb_reg_reset() { shadow.clear(); }

void tb_reg_write(int offset, int data, int strb) {
  const uint32_t word = uint32_t(offset) & ~3u;
  if (!is_staging(word)) return;
  auto found = shadow.find(word);
  uint32_t value = found == shadow.end() ? dgs::reg_reset_value(word) : found->second;
  for (int b = 0; b < 4; ++b) {
    if ((strb >> b) & 1) {
      value = (value & ~(0xFFu << (8 * b))) | (uint32_t(data) & (0xFFu << (8 * b)));
    }
  }
  shadow[word] = value;
}

int tb_reg_shadow(int offset) {
  auto found = shadow.find(uint32_t(offset));
  return int(found == shadow.end() ? dgs::reg_reset_value(uint32_t(offset)) : found->second);
}

// JOBS

void tb_batch_begin() {
  batch_first = jobs.size();
  mem.clear_write_counts();
}

int tb_job_submitted() {
  Job job;
  job.id = uint32_t(jobs.size());
  job.regs = shadow;
  dgs::ModelOptions options;
  options.sort_entries = build.sort_entries;
  options.sh_degree_max = build.sh_degree_max;
  job.model = dgs::run_model(job.regs, scene_reader, options);
  job.params = dgs::parse_job(job.regs);
  job.valid = dgs::job_is_valid(job.params, build.sh_degree_max);
  if (job.valid) describe_planes(job);
  jobs.push_back(job);
  Job& added = jobs.back();
  for (const Plane& plane : added.planes) {
    for (uint64_t y = 0; y < plane.height; ++y) {
      mem.fill(plane.base + y * plane.stride, size_t(plane.width) * plane.bytes_per_pixel, kFill);
    }
    for_each_guard(plane, [&](uint64_t addr) {
      if (!protected_byte(addr)) mem.fill(addr, 1, kFill);
    });
  }
  std::printf("JOB %u tag 0x%x submitted: model status %u, G %llu, culled %llu, keys_min %llu, "
              "pairs %llu, tiles %llu, max list %llu\n",
              added.id, added.params.tag, added.model.status,
              (unsigned long long)added.model.projected, (unsigned long long)added.model.culled,
              (unsigned long long)added.model.keys_min,
              (unsigned long long)added.model.pairs_model, (unsigned long long)added.model.tiles,
              (unsigned long long)added.model.max_list);
  std::fflush(stdout);
  return int(added.id);
}

int tb_job_model_status(int id) {
  Job* job = find_job(id);
  return job ? int(job->model.status) : -1;
}

int tb_job_tag(int id) {
  Job* job = find_job(id);
  return job ? int(job->params.tag & 0xFFFFu) : -1;
}

int64_t tb_job_cycle_bound(int id, int slowdown) {
  Job* job = find_job(id);
  if (!job) return 0;
  const dgs::ModelResult& m = job->model;
  const uint64_t lanes_factor = 256 / std::max(1u, build.lanes);
  const uint64_t pairs = std::max<uint64_t>(m.pairs_model, m.keys_min);
  const uint64_t work = 4 * m.projected + 4 * m.keys_min + 2 * lanes_factor * pairs +
                        64 * uint64_t(m.tiles) + 4 * uint64_t(job->params.gauss_count) +
                        4 * m.spill_keys;
  return int64_t((20000 + 2 * work) * uint64_t(std::max(1, slowdown)));
}

void tb_job_expected_perf(int id, int64_t* projected, int64_t* culled, int64_t* nonfinite,
                          int64_t* tiles, int64_t* keys_min) {
  Job* job = find_job(id);
  if (!job) return;
  *projected = int64_t(job->model.projected);
  *culled = int64_t(job->model.culled);
  *nonfinite = int64_t(job->model.nonfinite);
  *tiles = int64_t(job->model.tiles);
  *keys_min = int64_t(job->model.keys_min);
}

void tb_job_model_counts(int id, int64_t* pairs_model, int64_t* max_list, int64_t* terminated) {
  Job* job = find_job(id);
  if (!job) return;
  *pairs_model = int64_t(job->model.pairs_model);
  *max_list = int64_t(job->model.max_list);
  *terminated = int64_t(job->model.terminated);
}

// Spill needs of the model and the spill bytes written in the batch
void tb_job_spill(int id, int64_t* need_min, int64_t* need_max, int64_t* list_bound, int* undecided,
                  int64_t* written) {
  *need_min = *need_max = *list_bound = *written = 0;
  *undecided = 0;
  Job* job = find_job(id);
  if (!job) return;
  *need_min = int64_t(job->model.spill_need_min);
  *need_max = int64_t(job->model.spill_need_max);
  *list_bound = int64_t(job->model.max_list_bound);
  *undecided = job->model.spill_undecided;
  if (!job->valid) return;
  const Region spill{job->params.spill_base, job->params.spill_base + job->params.spill_size};
  int64_t count = 0;
  mem.for_each_written([&](uint64_t addr, uint8_t) { count += spill.contains(addr); });
  *written = count;
}

// Spill needs of the staged job, before it is submitted
void tb_staged_spill_need(int64_t* need_min, int64_t* need_max) {
  dgs::ModelOptions options;
  options.sort_entries = build.sort_entries;
  options.sh_degree_max = build.sh_degree_max;
  const dgs::ModelResult result = dgs::run_model(shadow, scene_reader, options);
  *need_min = int64_t(result.spill_need_min);
  *need_max = int64_t(result.spill_need_max);
}

// Output planes against the model; returns the number of failed rules
int tb_job_check_output(int id) {
  Job* job = find_job(id);
  if (!job) return 1;
  int failures = 0;
  const bool fp16 = job->params.out_fp16;
  for (int kind = 0; kind < 3; ++kind) {
    Tally tally;
    for (const Plane& plane : job->planes) {
      const int plane_kind = std::strcmp(plane.name, "color") == 0   ? 0
                             : std::strcmp(plane.name, "depth") == 0 ? 1
                                                                     : 2;
      if (plane_kind != kind) continue;
      const bool rgba8 = kind == 0 && !fp16;
      const int tolerance = rgba8 ? 1 : kind == 0 ? 2 : 1;
      const int hard = rgba8 ? 4 : kind == 2 ? 1 << 19 : 1 << 20;
      compare_plane(*job, plane, tally, tolerance, hard);
    }
    if (tally.samples == 0) continue;
    const double within = 100.0 * double(tally.within) / double(tally.samples);
    job->within[kind] = within;
    job->max_diff[kind] = tally.max_diff;
    job->samples[kind] = tally.samples;
    const char* what = kind == 0 ? (fp16 ? "color fp16" : "color rgba8") : kind == 1 ? "depth" : "trans";
    const char* unit = kind == 0 ? (fp16 ? "ulp" : "LSB") : "tolerance";
    const bool pass = within >= 99.9 && tally.beyond_hard == 0;
    std::printf(
        "ACCURACY job %u %s: %.4f%% within %d %s, max %d, %llu beyond the hard limit, %llu "
        "channels: %s\n",
        job->id, what, within,
        kind == 0 && !fp16 ? 1
        : kind == 0        ? 2
                           : 1,
        unit, tally.max_diff, (unsigned long long)tally.beyond_hard,
        (unsigned long long)tally.samples, pass ? "pass" : "FAIL");
    if (!pass) ++failures;
  }
  std::fflush(stdout);
  return failures;
}

// Each tile of each plane against the targets on its own channels; returns the tiles that
// miss them
int tb_job_check_tiles(int id) {
  Job* job = find_job(id);
  if (!job) return 1;
  uint32_t checked = 0;
  uint32_t failed = 0;
  for (const Plane& plane : job->planes) {
    const int kind = kind_of(plane);
    int tolerance;
    int hard;
    plane_limits(*job, kind, &tolerance, &hard);
    for (uint32_t ty = 0; ty < (plane.height + 15) / 16; ++ty) {
      for (uint32_t tx = 0; tx < (plane.width + 15) / 16; ++tx) {
        Tally tally;
        tally.printed = 8;
        compare_plane(*job, plane, tally, tolerance, hard,
                      Window{16 * tx, 16 * ty, 16 * tx + 16, 16 * ty + 16});
        ++checked;
        const bool pass = tally.within * 1000 >= tally.samples * 999 && tally.beyond_hard == 0;
        if (!pass) {
          if (failed < 16) {
            std::printf("TILE job %u view %u %s tile (%u,%u): %llu of %llu channels within %d, "
                        "max %d\n",
                        job->id, plane.view, plane.name, tx, ty,
                        (unsigned long long)tally.within, (unsigned long long)tally.samples,
                        tolerance, tally.max_diff);
          }
          ++failed;
        }
      }
    }
  }
  std::printf("TILES job %u: %u of %u plane tiles meet the targets\n", job->id, checked - failed,
              checked);
  std::fflush(stdout);
  return int(failed);
}

// List length and splats taken up to termination of one tile in the model, tile = ty*TX + tx
int tb_job_tile_list(int id, int view, int tile, int64_t* length, int64_t* taken) {
  Job* job = find_job(id);
  *length = *taken = 0;
  if (!job || view < 0 || view > 1) return -1;
  const dgs::ModelResult& m = job->model;
  if (tile < 0 || size_t(tile) >= m.list_len[view].size() ||
      size_t(tile) >= m.list_taken[view].size())
    return -1;
  *length = int64_t(m.list_len[view][size_t(tile)]);
  *taken = int64_t(m.list_taken[view][size_t(tile)]);
  return 0;
}

double tb_job_within(int id, int kind) {
  Job* job = find_job(id);
  return job ? job->within[kind] : 0.0;
}

int tb_job_max_diff(int id, int kind) {
  Job* job = find_job(id);
  return job ? job->max_diff[kind] : -1;
}

// Every pixel byte written once, guard bytes unchanged; returns the number of bad bytes
int tb_job_check_writes(int id, int exactly_once) {
  Job* job = find_job(id);
  if (!job) return 1;
  uint64_t unwritten = 0;
  uint64_t repeated = 0;
  uint64_t guard = 0;
  for (const Plane& plane : job->planes) {
    for (uint64_t y = 0; y < plane.height; ++y) {
      for (uint64_t b = 0; b < uint64_t(plane.width) * plane.bytes_per_pixel; ++b) {
        const uint64_t addr = plane.base + y * plane.stride + b;
        const uint8_t count = mem.write_count(addr);
        if (count == 0) ++unwritten;
        if (count > 1) ++repeated;
      }
    }
    for_each_guard(plane, [&](uint64_t addr) {
      if (protected_byte(addr)) return;
      if (mem.read_byte(addr) != kFill || mem.write_count(addr) != 0) {
        if (guard < 4) {
          std::printf("GUARD job %u view %u %s: byte 0x%llx changed\n", job->id, plane.view,
                      plane.name, (unsigned long long)addr);
        }
        ++guard;
      }
    });
  }
  if (!exactly_once) unwritten = repeated = 0;
  if (unwritten || repeated || guard) {
    std::printf("WRITES job %u: %llu pixel bytes unwritten, %llu written more than once, %llu "
                "guard bytes changed\n",
                job->id, (unsigned long long)unwritten, (unsigned long long)repeated,
                (unsigned long long)guard);
  }
  return int(unwritten + repeated + guard);
}

// Bytes written in the batch outside every job's planes and scratch; jobs listed in
// no_output may write nothing at all
int tb_batch_stray_writes(int no_plane_mask) {
  uint64_t stray = 0;
  mem.for_each_written([&](uint64_t addr, uint8_t) {
    bool allowed = false;
    for (size_t j = batch_first; j < jobs.size() && !allowed; ++j) {
      const Job& job = jobs[j];
      const uint32_t bit = uint32_t(j - batch_first);
      if (!job.valid || job.model.status == DGS_STATUS_PARAM) continue;
      if (bit < 32 && ((uint32_t(no_plane_mask) >> bit) & 1)) continue;
      for (const Region& r : job.scratch) allowed |= r.contains(addr);
      if (job.model.status == DGS_STATUS_KEYBUF) continue;
      for (const Plane& plane : job.planes) allowed |= plane.pixel(addr);
    }
    if (!allowed) {
      if (stray < 4) std::printf("STRAY write at 0x%llx\n", (unsigned long long)addr);
      ++stray;
    }
  });
  if (stray) std::printf("WRITES %llu bytes written outside the jobs' planes and scratch\n",
                         (unsigned long long)stray);
  return int(stray);
}

// Tiles of each plane of the batch that have every pixel byte written, for a hung job
void tb_batch_progress() {
  for (size_t j = batch_first; j < jobs.size(); ++j) {
    for (const Plane& plane : jobs[j].planes) {
      const uint32_t tiles_x = (plane.width + 15) / 16;
      const uint32_t tiles_y = (plane.height + 15) / 16;
      uint32_t complete = 0;
      uint32_t untouched = 0;
      std::string missing;
      for (uint32_t ty = 0; ty < tiles_y; ++ty) {
        for (uint32_t tx = 0; tx < tiles_x; ++tx) {
          uint64_t written = 0;
          uint64_t bytes = 0;
          for (uint32_t y = ty * 16; y < std::min(plane.height, ty * 16 + 16); ++y) {
            for (uint32_t x = tx * 16; x < std::min(plane.width, tx * 16 + 16); ++x) {
              for (uint32_t b = 0; b < plane.bytes_per_pixel; ++b) {
                ++bytes;
                written += mem.write_count(plane.base + uint64_t(y) * plane.stride +
                                           uint64_t(x) * plane.bytes_per_pixel + b) != 0;
              }
            }
          }
          if (written == bytes) {
            ++complete;
          } else {
            if (written == 0) ++untouched;
            if (missing.size() < 60) {
              missing += " (" + std::to_string(tx) + "," + std::to_string(ty) + ")";
            }
          }
        }
      }
      std::printf("PROGRESS job %zu view %u %s: %u of %u tiles written, %u untouched, first missing%s\n",
                  j, plane.view, plane.name, complete, tiles_x * tiles_y, untouched,
                  missing.c_str());
    }
  }
  std::fflush(stdout);
}

// Pixel bytes of every plane of a job, row by row, for comparisons across builds
int tb_job_dump(int id, const char* path) {
  Job* job = find_job(id);
  FILE* file = std::fopen(path, "wb");
  if (!job || !file) {
    if (file) std::fclose(file);
    std::printf("ERROR cannot dump job %d to %s\n", id, path);
    return 1;
  }
  std::vector<uint8_t> row;
  for (const Plane& plane : job->planes) {
    row.resize(size_t(plane.width) * plane.bytes_per_pixel);
    for (uint64_t y = 0; y < plane.height; ++y) {
      for (size_t b = 0; b < row.size(); ++b) row[b] = mem.read_byte(plane.base + y * plane.stride + b);
      std::fwrite(row.data(), 1, row.size(), file);
    }
  }
  std::fclose(file);
  std::printf("DUMP job %d to %s\n", id, path);
  return 0;
}

// Accuracy of what a hung batch has written so far, for the failure report
void tb_batch_accuracy() {
  for (size_t j = batch_first; j < jobs.size(); ++j) tb_job_check_output(int(j));
}

// Raw output bytes of two jobs with the same model input
int tb_job_compare_raw(int id_a, int id_b) {
  Job* a = find_job(id_a);
  Job* b = find_job(id_b);
  if (!a || !b || a->planes.size() != b->planes.size()) return 1;
  uint64_t differ = 0;
  uint64_t bytes = 0;
  for (size_t p = 0; p < a->planes.size(); ++p) {
    const Plane& pa = a->planes[p];
    const Plane& pb = b->planes[p];
    for (uint64_t y = 0; y < pa.height; ++y) {
      for (uint64_t x = 0; x < uint64_t(pa.width) * pa.bytes_per_pixel; ++x) {
        const uint8_t va = mem.read_byte(pa.base + y * pa.stride + x);
        const uint8_t vb = mem.read_byte(pb.base + y * pb.stride + x);
        ++bytes;
        if (va != vb) {
          if (differ < 4) {
            std::printf("RAW view %u %s pixel (%llu,%llu) byte %llu: 0x%02x against 0x%02x\n",
                        pa.view, pa.name, (unsigned long long)(x / pa.bytes_per_pixel),
                        (unsigned long long)y, (unsigned long long)(x % pa.bytes_per_pixel), va, vb);
          }
          ++differ;
        }
      }
    }
  }
  std::printf("RAW jobs %d and %d: %llu of %llu output bytes differ\n", id_a, id_b,
              (unsigned long long)differ, (unsigned long long)bytes);
  return int(std::min<uint64_t>(differ, 1u << 30));
}

// Address of a job object for error injection: 0 scene, 1 record array of view 0,
// 2 key buffer, 3 color plane of view 0, 4 record array of view 1, 5 spill area
void tb_job_region(int id, int which, int64_t* lo, int64_t* hi) {
  Job* job = find_job(id);
  *lo = *hi = 0;
  if (!job) return;
  const dgs::JobParams& p = job->params;
  switch (which) {
    case 0:
      *lo = int64_t(p.scene_base);
      *hi = int64_t(p.scene_base + 128ull * p.gauss_count);
      break;
    case 1:
    case 4: {
      const uint64_t base = p.view[which == 1 ? 0 : 1].rec2d_base;
      *lo = int64_t(base);
      *hi = int64_t(base + 32ull * p.gauss_count);
      break;
    }
    case 2:
      *lo = int64_t(p.keybuf_base);
      *hi = int64_t(p.keybuf_base + p.keybuf_size);
      break;
    case 5:
      *lo = int64_t(p.spill_base);
      *hi = int64_t(p.spill_base + p.spill_size);
      break;
    case 3:
      if (!job->planes.empty()) {
        *lo = int64_t(job->planes[0].base);
        *hi = int64_t(job->planes[0].end());
      }
      break;
    default:
      break;
  }
}

// Bytes from the first to the last pixel of plane index of a job; returns -1 past the last plane
int tb_job_plane(int id, int index, int64_t* lo, int64_t* hi) {
  Job* job = find_job(id);
  *lo = *hi = 0;
  if (!job || index < 0 || size_t(index) >= job->planes.size()) return -1;
  *lo = int64_t(job->planes[size_t(index)].base);
  *hi = int64_t(job->planes[size_t(index)].end());
  return 0;
}

}  // extern "C"

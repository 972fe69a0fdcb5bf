#include <cstdint>
#include <cstdio>
#include <cstring>
#include <vector>

#include "dgs_model.h"
#include "dgs_regs.h"
#include "dgs_scene.h"

typedef uint8_t svBit;
typedef uint32_t svBitVecVal;

extern "C" {
void tb_set_build(int lanes, int sort_entries, int sh_degree_max);
int tb_scene_open(const char* name, int seed, int variant);
int tb_scene_reg_count();
void tb_scene_reg(int index, int* offset, int* value);
void tb_reg_write(int offset, int data, int strb);
void tb_batch_begin();
int tb_job_submitted();
int tb_job_check_output(int id);
int tb_job_check_writes(int id, int exactly_once);
int tb_batch_stray_writes(int no_plane_mask);
double tb_job_within(int id, int kind);
int tb_job_max_diff(int id, int kind);
int tb_mem_errors();
void tb_mem_poke(int64_t addr, int value);
void tb_mem_step(svBit reset, svBit aw_valid, int aw_id, int64_t aw_addr, int aw_len,
                 int aw_size, int aw_burst, svBit w_valid, const svBitVecVal* w_data,
                 int64_t w_strb, svBit w_last, svBit b_ready, svBit ar_valid, int ar_id,
                 int64_t ar_addr, int ar_len, int ar_size, int ar_burst, svBit r_ready,
                 svBit* aw_ready, svBit* w_ready, svBit* ar_ready, svBit* b_valid, int* b_id,
                 int* b_resp, svBit* r_valid, int* r_id, svBitVecVal* r_data, int* r_resp,
                 svBit* r_last);
void tb_mem_config(int seed, int read_min, int read_max, int write_min, int write_max,
                   int aw_stall_pct, int w_stall_pct, int ar_stall_pct, int r_gap_pct,
                   int b_gap_pct, int reorder, int interleave);
}

namespace {

int failures = 0;

void expect(bool condition, const char* what) {
  std::printf("%s %s\n", condition ? "ok  " : "FAIL", what);
  if (!condition) ++failures;
}

// One single-beat write through the port, as the tile writer would issue it
void port_write(uint64_t addr, const uint8_t* bytes, uint64_t strobes) {
  svBitVecVal data[16] = {};
  for (unsigned k = 0; k < 64; ++k) data[k / 4] |= svBitVecVal(bytes[k]) << (8 * (k % 4));
  // outputs of the previous cycle carry over from call to call
  static svBit aw_ready = 0, w_ready = 0, ar_ready = 0, b_valid = 0, r_valid = 0, r_last = 0;
  static int b_id = 0, b_resp = 0, r_id = 0, r_resp = 0;
  static svBitVecVal r_data[16];
  bool aw_done = false, w_done = false, b_done = false;
  for (int cycle = 0; cycle < 100 && !b_done; ++cycle) {
    const bool aw = !aw_done, w = !w_done;
    const bool aw_fire = aw && aw_ready, w_fire = w && w_ready, b_fire = b_valid;
    tb_mem_step(0, aw, 1, int64_t(addr), 0, 6, 1, w, data, int64_t(strobes), 1, 1, 0, 0, 0, 0, 0,
                0, 1, &aw_ready, &w_ready, &ar_ready, &b_valid, &b_id, &b_resp, &r_valid, &r_id,
                r_data, &r_resp, &r_last);
    aw_done |= aw_fire;
    w_done |= w_fire;
    b_done |= b_fire;
  }
}

}  // namespace

int main() {
  tb_set_build(256, 4096, 3);
  tb_mem_config(1, 5, 5, 2, 2, 0, 0, 0, 0, 0, 0, 0);
  for (const char* name : {"smoke", "planes", "fp16_out"}) {
    std::printf("scene %s\n", name);
    if (tb_scene_open(name, 1, 0) != 0) return 1;
    dgs::Scene scene = dgs::make_scene(name, 1, 0);
    for (int i = 0; i < tb_scene_reg_count(); ++i) {
      int offset, value;
      tb_scene_reg(i, &offset, &value);
      tb_reg_write(offset, value, 0xF);
    }
    tb_batch_begin();
    const int id = tb_job_submitted();

    // An independent model run writes the expected output through the port
    const dgs::RegMap regs = dgs::scene_registers(scene);
    const dgs::JobParams job = dgs::parse_job(regs);
    const dgs::ModelResult model = dgs::run_model(regs, dgs::SceneMemory(scene).reader());
    struct PlaneRef {
      uint64_t base;
      uint32_t stride;
      uint32_t bpp;
      int kind;
    };
    uint64_t first_pixel = 0;
    for (uint32_t v = 0; v < job.views; ++v) {
      std::vector<PlaneRef> planes;
      if (job.color_en) planes.push_back({job.view[v].color_base, job.view[v].color_stride, job.out_fp16 ? 8u : 4u, 0});
      if (job.depth_en) planes.push_back({job.view[v].depth_base, job.view[v].depth_stride, 4u, 1});
      if (job.trans_en) planes.push_back({job.view[v].trans_base, job.view[v].trans_stride, 4u, 2});
      for (const PlaneRef& plane : planes) {
        if (v == 0 && plane.kind == 0) first_pixel = plane.base;
        const uint32_t pixels_per_beat = 64 / plane.bpp;
        for (uint32_t y = 0; y < job.height; ++y) {
          for (uint32_t x0 = 0; x0 < job.width; x0 += pixels_per_beat) {
            uint8_t bytes[64] = {};
            uint64_t strobes = 0;
            for (uint32_t i = 0; i < pixels_per_beat && x0 + i < job.width; ++i) {
              const size_t index = size_t(y) * job.width + x0 + i;
              uint8_t* out = bytes + i * plane.bpp;
              if (plane.kind == 0 && plane.bpp == 4) {
                for (int c = 0; c < 4; ++c) out[c] = dgs::encode_rgba8(model.view[v].color[index * 4 + c]);
              } else if (plane.kind == 0) {
                for (int c = 0; c < 4; ++c) {
                  const uint16_t h = dgs::encode_fp16(model.view[v].color[index * 4 + c]);
                  out[2 * c] = uint8_t(h);
                  out[2 * c + 1] = uint8_t(h >> 8);
                }
              } else {
                const float f = float(plane.kind == 1 ? model.view[v].depth[index] : model.view[v].trans[index]);
                uint32_t bits;
                std::memcpy(&bits, &f, 4);
                for (int b = 0; b < 4; ++b) out[b] = uint8_t(bits >> (8 * b));
              }
              strobes |= ((1ull << plane.bpp) - 1) << (i * plane.bpp);
            }
            port_write(plane.base + uint64_t(y) * plane.stride + uint64_t(x0) * plane.bpp, bytes, strobes);
          }
        }
      }
    }
    expect(tb_job_check_output(id) == 0, "model output passes");
    expect(tb_job_within(id, 0) == 100.0 && tb_job_max_diff(id, 0) == 0, "model output exact");
    expect(tb_job_check_writes(id, 1) == 0, "every pixel written once, guards intact");
    expect(tb_batch_stray_writes(0) == 0, "no stray write");
    expect(tb_mem_errors() == 0, "no AXI rule error");

    // one channel off by one stays inside the rule, by five fails it
    tb_mem_poke(int64_t(first_pixel), (dgs::encode_rgba8(model.view[0].color[0]) + 1) & 0xFF);
    if (!job.out_fp16) {
      expect(tb_job_check_output(id) == 0 && tb_job_max_diff(id, 0) == 1, "1 LSB accepted");
      tb_mem_poke(int64_t(first_pixel), (dgs::encode_rgba8(model.view[0].color[0]) + 5) & 0xFF);
      expect(tb_job_check_output(id) != 0, "5 LSB refused");
    }

    // binary32 planes: half a tolerance passes, a transmittance 1/16 off fails alone, and depths
    // off by two tolerances on 1% of the pixels fail
    auto poke32 = [](uint64_t addr, float value) {
      uint32_t bits;
      std::memcpy(&bits, &value, 4);
      for (int b = 0; b < 4; ++b) tb_mem_poke(int64_t(addr + b), int(bits >> (8 * b)) & 0xFF);
    };
    if (job.trans_en && job.depth_en) {
      tb_mem_poke(int64_t(first_pixel), dgs::encode_rgba8(model.view[0].color[0]));
      const dgs::ViewResult& view = model.view[0];
      size_t index = 0;
      while (index + 1 < view.trans.size() && view.trans[index] > 0.9) ++index;
      const uint32_t x = uint32_t(index % job.width), y = uint32_t(index / job.width);
      const uint64_t trans_at = job.view[0].trans_base + uint64_t(y) * job.view[0].trans_stride + 4 * x;
      const double trans = view.trans[index];
      const double tolerance = 1.1e-3 * (1 - trans) + 1.2e-5;
      poke32(trans_at, float(trans + 0.5 * tolerance));
      expect(tb_job_check_output(id) == 0, "transmittance half a tolerance off accepted");
      poke32(trans_at, float(trans + 1.0 / 16));
      expect(tb_job_check_output(id) != 0, "one transmittance 1/16 off refused");
      poke32(trans_at, float(trans));
      expect(tb_job_check_output(id) == 0, "transmittance restored");

      const size_t pixels = size_t(job.width) * job.height;
      for (size_t k = 0; k < pixels; k += 97) {
        const uint64_t depth_at = job.view[0].depth_base +
                                  uint64_t(k / job.width) * job.view[0].depth_stride + 4 * (k % job.width);
        const double depth = view.depth[k];
        poke32(depth_at, float(depth + 2 * (3.3e-3 * view.depth_far[k] + 0x1.0p-16 * depth) + 1e-3));
      }
      expect(tb_job_check_output(id) != 0, "1% of depths two tolerances off refused");
    }

    // a second write of a pixel, a guard byte and a stray byte are all found
    uint8_t junk[64] = {};
    port_write(first_pixel, junk, 0xF);
    expect(tb_job_check_writes(id, 1) != 0, "repeated pixel write found");
    tb_mem_poke(int64_t(first_pixel - 1), 0);
    expect(tb_job_check_writes(id, 0) != 0, "guard byte change found");
    port_write(0x7F00000000ull, junk, 1);
    expect(tb_batch_stray_writes(0) == 1, "stray write found");
  }
  std::printf("%s: %d failures\n", failures ? "FAIL" : "PASS", failures);
  return failures ? 1 : 0;
}

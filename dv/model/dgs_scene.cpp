#include "dgs_scene.h"

#include <algorithm>
#include <cmath>
#include <cstring>
#include <stdexcept>

#include "dgs_regs.h"

namespace dgs {

namespace {

constexpr double kPi = 3.14159265358979323846;

// RANDOM NUMBERS
// splitmix64 keeps scenes identical across compilers and libraries.
class Rng {
 public:
  explicit Rng(uint64_t seed) : state_(seed) {}
  uint64_t next() {
    uint64_t z = (state_ += 0x9E3779B97F4A7C15ull);
    z = (z ^ (z >> 30)) * 0xBF58476D1CE4E5B9ull;
    z = (z ^ (z >> 27)) * 0x94D049BB133111EBull;
    return z ^ (z >> 31);
  }
  double uniform() { return double(next() >> 11) * 0x1.0p-53; }
  double uniform(double lo, double hi) { return lo + (hi - lo) * uniform(); }
  uint32_t below(uint32_t n) { return uint32_t(next() % n); }
  double normal() {
    double u1 = std::max(uniform(), 1e-300), u2 = uniform();
    return std::sqrt(-2.0 * std::log(u1)) * std::cos(2 * kPi * u2);
  }

 private:
  uint64_t state_;
};

uint64_t name_hash(const std::string& name) {
  uint64_t h = 0xCBF29CE484222325ull;
  for (char c : name) h = (h ^ uint8_t(c)) * 0x100000001B3ull;
  return h;
}

uint32_t float_bits(double v) {
  float f = float(v);
  uint32_t b;
  std::memcpy(&b, &f, 4);
  return b;
}

uint64_t round_up(uint64_t value, uint64_t step) { return (value + step - 1) / step * step; }

// Spill bytes for a list of up to keys keys on any build
uint32_t spill_for_any_build(uint64_t keys) {
  uint64_t need = 64;
  for (uint32_t entries : {1024u, 2048u, 4096u}) need = std::max(need, spill_bytes(keys, entries));
  return uint32_t(need);
}

// Sort entries named by bits 1:0 of a variant: 1,024, 2,048 or 4,096
uint32_t variant_entries(uint32_t variant) { return 1024u << std::min(variant & 3u, 2u); }

// Key-buffer bytes that hold the widest row of lists in one half
uint32_t keybuf_for_rows(const std::vector<std::vector<uint32_t>>& rows) {
  uint64_t widest = 0;
  for (const auto& row : rows) {
    uint64_t bytes = round_up(8 * row.size(), 64);
    for (uint32_t keys : row) bytes += round_up(8ull * keys, 64);
    widest = std::max(widest, bytes);
  }
  return uint32_t(round_up(2 * widest + 2 * 4096, 512));
}

// SCENE DESCRIPTION
struct GenGaussian {
  double pos[3];
  double scale[3];
  double rot[4];
  double opacity;
  double sh[48];
};

struct Patch {
  uint32_t gaussian;
  uint32_t offset;
  std::vector<uint8_t> bytes;
};

struct Camera {
  double rot[3][3];  // world to view
  double center[3];
  double fx, fy, cx, cy;
};

using Mat3 = std::array<std::array<double, 3>, 3>;

Mat3 rotation_yx(double yaw_deg, double pitch_deg) {
  double a = yaw_deg * kPi / 180, b = pitch_deg * kPi / 180;
  Mat3 yaw = {{{std::cos(a), 0, std::sin(a)}, {0, 1, 0}, {-std::sin(a), 0, std::cos(a)}}};
  Mat3 pitch = {{{1, 0, 0}, {0, std::cos(b), -std::sin(b)}, {0, std::sin(b), std::cos(b)}}};
  Mat3 out{};
  for (int i = 0; i < 3; ++i)
    for (int j = 0; j < 3; ++j)
      for (int k = 0; k < 3; ++k) out[i][j] += pitch[i][k] * yaw[k][j];
  return out;
}

struct Rig {
  Mat3 rot;  // world to view, shared by both eyes
  double center[3];
  double baseline;
};

Camera eye(const Rig& rig, int view, double fx, double fy, double cx, double cy) {
  Camera cam{};
  for (int i = 0; i < 3; ++i)
    for (int j = 0; j < 3; ++j) cam.rot[i][j] = rig.rot[i][j];
  double offset = (view == 0 ? -0.5 : 0.5) * rig.baseline;
  for (int j = 0; j < 3; ++j) cam.center[j] = rig.center[j] + rig.rot[0][j] * offset;
  cam.fx = fx;
  cam.fy = fy;
  cam.cx = cx;
  cam.cy = cy;
  return cam;
}

// Memory is laid out upward from a fixed start, each buffer after a random gap. Some
// buffers start just before a 4 KB boundary so that their bursts meet a page end.
class Layout {
 public:
  Layout(Rng& rng, uint64_t start) : rng_(rng), cursor_(start) {}
  uint64_t place(uint64_t size, uint64_t align, bool near_page_end) {
    cursor_ += 64 * rng_.below(33);
    uint64_t base;
    if (near_page_end && align < 4096) {
      uint64_t before = align * (1 + rng_.below(2));
      uint64_t boundary = round_up(cursor_ + before, 4096);
      base = boundary - before;
    } else {
      base = round_up(cursor_, align);
    }
    cursor_ = base + std::max<uint64_t>(size, 1);
    return base;
  }
  uint64_t end() const { return round_up(cursor_ + 4096, 4096); }

 private:
  Rng& rng_;
  uint64_t cursor_;
};

class Builder {
 public:
  Builder(const std::string& name, uint32_t seed)
      : rng_(name_hash(name) ^ (uint64_t(seed) * 0x9E3779B97F4A7C15ull)) {
    scene.name = name;
    scene.seed = seed;
    rig.rot = rotation_yx(0, 0);
    rig.center[0] = rig.center[1] = rig.center[2] = 0;
    rig.baseline = 0.064;
  }

  Rng& rng() { return rng_; }

  // JOB FIELDS
  uint32_t tag = 1;
  uint32_t width = 64, height = 64, views = 2;
  bool rec_fp32 = false, out_fp16 = false;
  uint32_t sh_degree = 3;
  bool color_en = true, depth_en = false, trans_en = false;
  uint32_t plane_en = 0;
  double planes[4][4] = {};
  double background[4] = {0, 0, 0, 0};
  double dilation = 0.3, k_sigma = 3.0, alpha_cap = 0.99, alpha_min = 1.0 / 255.0;
  double t_term = 1e-4, near_plane = 0.2, guard_band = 256.0;
  uint32_t band_cap = 0, strip_height = 4, run_ahead = 320;
  uint32_t keybuf_size = 256 * 1024, spill_size = 16 * 1024;
  uint32_t spill_guard = 0;           // bytes kept free past the spill area
  uint32_t plane_pad[3] = {0, 0, 0};  // extra bytes per row, color, depth, transmittance
  double focal = 64;
  uint64_t memory_start = 0x10000;  // lowest address of the scene's buffers
  Rig rig;
  std::vector<GenGaussian> gaussians;
  std::vector<Patch> patches;
  // Registers written after the regular ones, to break one rule on purpose
  std::vector<std::pair<uint32_t, uint32_t>> overrides;
  Scene scene;

  // CYCLOPEAN PLACEMENT
  // Places a Gaussian whose mean projects to (u, v) at depth z in the rig's middle eye,
  // with a projected radius of about radius_px at k = 3.
  GenGaussian place(double u, double v, double z, double radius_px, double aspect) {
    GenGaussian g{};
    double cx = width / 2.0, cy = height / 2.0;
    double local[3] = {(u - cx) * z / focal, (v - cy) * z / focal, z};
    for (int j = 0; j < 3; ++j) {
      g.pos[j] = rig.center[j];
      for (int i = 0; i < 3; ++i) g.pos[j] += rig.rot[i][j] * local[i];
    }
    double major = radius_px / 3.0 * z / focal;
    g.scale[0] = major;
    g.scale[1] = major / aspect;
    g.scale[2] = major / aspect;
    random_rotation(g.rot);
    g.opacity = 1.0;
    return g;
  }

  void random_rotation(double rot[4]) {
    double u1 = rng_.uniform(), u2 = rng_.uniform(), u3 = rng_.uniform();
    double a = std::sqrt(1 - u1), b = std::sqrt(u1);
    double length = rng_.uniform(0.5, 2.0);
    rot[0] = length * a * std::sin(2 * kPi * u2);
    rot[1] = length * a * std::cos(2 * kPi * u2);
    rot[2] = length * b * std::sin(2 * kPi * u3);
    rot[3] = length * b * std::cos(2 * kPi * u3);
  }

  // Splats that every coverage rule puts in tile (tx, ty) alone: the mean lies within a
  // pixel of the tile's center and the radius is at most 5 pixels. Needs a zero baseline.
  void add_tile_splats(uint32_t tx, uint32_t ty, uint32_t count, double z_lo, double z_hi,
                       double opacity_lo, double opacity_hi) {
    for (uint32_t n = 0; n < count; ++n) {
      double u = 16.0 * tx + 8 + rng_.uniform(-1, 1);
      double v = 16.0 * ty + 8 + rng_.uniform(-1, 1);
      GenGaussian g =
          place(u, v, rng_.uniform(z_lo, z_hi), rng_.uniform(2, 3.5), rng_.uniform(1, 1.5));
      g.opacity = rng_.uniform(opacity_lo, opacity_hi);
      random_sh(g, 0.4, 0.1);
      gaussians.push_back(g);
    }
  }

  void shuffle() {
    for (size_t n = gaussians.size(); n > 1; --n)
      std::swap(gaussians[n - 1], gaussians[rng_.below(uint32_t(n))]);
  }

  void random_sh(GenGaussian& g, double dc, double rest) {
    for (int k = 0; k < 48; ++k)
      g.sh[k] = k < 3 ? rng_.uniform(-dc, dc) : rng_.uniform(-rest, rest);
  }

  // Uniform means over the viewport widened by margin pixels, depths uniform in volume.
  void add_random(uint32_t count, double z_near, double z_far, double radius_lo, double radius_hi,
                  double opacity_lo, double opacity_hi, double margin = 0, double aspect_hi = 3) {
    for (uint32_t n = 0; n < count; ++n) {
      double u = rng_.uniform(-margin, width + margin);
      double v = rng_.uniform(-margin, height + margin);
      double c = rng_.uniform(z_near * z_near * z_near, z_far * z_far * z_far);
      double z = std::cbrt(c);
      double radius = rng_.uniform(radius_lo, radius_hi);
      double aspect = rng_.uniform(1, aspect_hi);
      GenGaussian g = place(u, v, z, radius, aspect);
      g.opacity = rng_.uniform(opacity_lo, opacity_hi);
      random_sh(g, 0.3, 0.1);
      gaussians.push_back(g);
    }
  }

  Scene finish() {
    uint32_t count = uint32_t(gaussians.size());
    uint32_t tiles_x = (width + 15) / 16;
    Layout layout(rng_, memory_start);

    // PLACEMENT
    uint64_t scene_base = layout.place(128ull * count, 64, true);
    uint64_t rec2d_base[2], color_base[2], depth_base[2], trans_base[2];
    uint32_t color_stride, depth_stride, trans_stride;
    uint32_t color_bytes = out_fp16 ? 8 : 4;
    color_stride =
        uint32_t(round_up(tiles_x * 16 * color_bytes + plane_pad[0], out_fp16 ? 128 : 64));
    depth_stride = uint32_t(round_up(tiles_x * 64 + plane_pad[1], 64));
    trans_stride = uint32_t(round_up(tiles_x * 64 + plane_pad[2], 64));
    for (uint32_t v = 0; v < 2; ++v) rec2d_base[v] = layout.place(32ull * count, 1024, v == 1);
    uint64_t keybuf_base = layout.place(keybuf_size, 256, true);
    uint64_t spill_base = layout.place(uint64_t(spill_size) + spill_guard, 64, false);
    for (uint32_t v = 0; v < 2; ++v) {
      color_base[v] = layout.place(uint64_t(color_stride) * height, out_fp16 ? 128 : 64, v == 0);
      depth_base[v] = layout.place(uint64_t(depth_stride) * height, 64, v == 1);
      trans_base[v] = layout.place(uint64_t(trans_stride) * height, 64, true);
    }
    scene.mem_bytes = layout.end();
    scene.width = width;
    scene.height = height;
    scene.views = views;

    // JOB REGISTERS
    auto w = [&](uint32_t offset, uint32_t value) { scene.reg_writes.push_back({offset, value}); };
    auto w_addr = [&](uint32_t lo, uint64_t addr) {
      w(lo, uint32_t(addr));
      w(lo + 4, uint32_t(addr >> 32));
    };
    uint32_t cfg = views | (rec_fp32 ? DGS_CFG_REC_FP32 : 0) | (out_fp16 ? DGS_CFG_OUT_FP16 : 0) |
                   (sh_degree << DGS_CFG_SH_SHIFT) | (color_en ? DGS_CFG_COLOR_EN : 0) |
                   (depth_en ? DGS_CFG_DEPTH_EN : 0) | (trans_en ? DGS_CFG_TRANS_EN : 0) |
                   (plane_en << DGS_CFG_PLANE_EN_SHIFT);
    w(DGS_JOB_TAG, tag);
    w(DGS_JOB_CFG, cfg);
    w_addr(DGS_SCENE_BASE_LO, scene_base);
    w(DGS_GAUSS_COUNT, count);
    w(DGS_VIEWPORT, width | (height << DGS_VIEWPORT_H_SHIFT));
    for (int c = 0; c < 4; ++c) w(DGS_BG(c), float_bits(background[c]));
    w(DGS_DILATION, float_bits(dilation));
    w(DGS_K_SIGMA, float_bits(k_sigma));
    w(DGS_ALPHA_CAP, float_bits(alpha_cap));
    w(DGS_ALPHA_MIN, float_bits(alpha_min));
    w(DGS_T_TERM, float_bits(t_term));
    w(DGS_NEAR, float_bits(near_plane));
    w(DGS_GUARD, float_bits(guard_band));
    w(DGS_TILING, band_cap | (strip_height << DGS_TILING_STRIP_SHIFT) |
                      (run_ahead << DGS_TILING_RUNAHEAD_SHIFT));
    w_addr(DGS_KEYBUF_BASE_LO, keybuf_base);
    w(DGS_KEYBUF_SIZE, keybuf_size);
    w_addr(DGS_SPILL_BASE_LO, spill_base);
    w(DGS_SPILL_SIZE, spill_size);
    for (int p = 0; p < 4; ++p)
      for (int i = 0; i < 4; ++i) w(DGS_PLANE(p, i), float_bits(planes[p][i]));
    for (uint32_t v = 0; v < 2; ++v) {
      Camera cam = eye(rig, int(v), focal, focal, width / 2.0, height / 2.0);
      for (int r = 0; r < 3; ++r) {
        double t = 0;
        for (int c = 0; c < 3; ++c) t -= cam.rot[r][c] * cam.center[c];
        for (int c = 0; c < 3; ++c) w(DGS_V_MAT(v, r, c), float_bits(cam.rot[r][c]));
        w(DGS_V_MAT(v, r, 3), float_bits(t));
      }
      w(DGS_V_FX(v), float_bits(cam.fx));
      w(DGS_V_FY(v), float_bits(cam.fy));
      w(DGS_V_CX(v), float_bits(cam.cx));
      w(DGS_V_CY(v), float_bits(cam.cy));
      w_addr(DGS_V_REC2D_LO(v), rec2d_base[v]);
      w_addr(DGS_V_COLOR_LO(v), color_base[v]);
      w(DGS_V_COLOR_STRIDE(v), color_stride);
      w_addr(DGS_V_DEPTH_LO(v), depth_base[v]);
      w(DGS_V_DEPTH_STRIDE(v), depth_stride);
      w_addr(DGS_V_TRANS_LO(v), trans_base[v]);
      w(DGS_V_TRANS_STRIDE(v), trans_stride);
    }
    for (auto& o : overrides) w(o.first, o.second);

    // RECORDS
    std::vector<uint8_t> records(128ull * count);
    for (uint32_t g = 0; g < count; ++g) encode_record(gaussians[g], &records[128ull * g]);
    for (const Patch& p : patches)
      std::copy(p.bytes.begin(), p.bytes.end(), records.begin() + 128ull * p.gaussian + p.offset);
    scene.mem_init.push_back({scene_base, std::move(records)});
    return scene;
  }

  // Bytes of record field f (0 position x, 10 opacity, 11 + k coefficient k) in this format.
  uint32_t field_offset(uint32_t f) const { return rec_fp32 ? 4 * f : 2 * f; }
  std::vector<uint8_t> field_bytes(uint32_t bits) const {
    if (rec_fp32)
      return {uint8_t(bits), uint8_t(bits >> 8), uint8_t(bits >> 16), uint8_t(bits >> 24)};
    return {uint8_t(bits), uint8_t(bits >> 8)};
  }
  // Non-finite patterns of the record format: 0 +inf, 1 -inf, 2 quiet NaN, 3 signalling NaN
  uint32_t nonfinite_bits(uint32_t kind) const {
    static const uint32_t fp16[4] = {0x7C00u, 0xFC00u, 0x7E00u, 0x7C01u};
    static const uint32_t fp32[4] = {0x7F800000u, 0xFF800000u, 0x7FC00000u, 0x7F800001u};
    return rec_fp32 ? fp32[kind & 3] : fp16[kind & 3];
  }

 private:
  void encode_record(const GenGaussian& g, uint8_t* out) {
    double fields[59];
    for (int k = 0; k < 3; ++k) {
      fields[k] = g.pos[k];
      fields[3 + k] = g.scale[k];
    }
    for (int k = 0; k < 4; ++k) fields[6 + k] = g.rot[k];
    fields[10] = g.opacity;
    for (int k = 0; k < 48; ++k) fields[11 + k] = g.sh[k];
    if (rec_fp32) {
      for (int f = 0; f < 23; ++f) {
        uint32_t b = float_bits(fields[f]);
        for (int k = 0; k < 4; ++k) out[4 * f + k] = uint8_t(b >> (8 * k));
      }
      for (int k = 92; k < 128; ++k) out[k] = uint8_t(rng_.next());
    } else {
      for (int f = 0; f < 59; ++f) {
        uint16_t h = fp16_from_double(fields[f]);
        out[2 * f] = uint8_t(h);
        out[2 * f + 1] = uint8_t(h >> 8);
      }
      for (int k = 118; k < 128; ++k) out[k] = uint8_t(rng_.next());
    }
  }

  Rng rng_;
};

// CASES

Scene case_smoke(uint32_t seed, uint32_t variant) {
  Builder b("smoke", seed);
  b.width = b.height = 64;
  b.sh_degree = variant == 1 ? 0 : 3;  // variant 1 runs on a build without SH
  b.background[0] = 0.1;
  b.background[1] = 0.2;
  b.background[2] = 0.3;
  b.background[3] = 1.0;
  b.rig.rot = rotation_yx(2.0, -1.5);
  b.add_random(200, 2, 10, 2, 12, 0.3, 1.0, 8);
  return b.finish();
}

Scene case_equal_depths(uint32_t seed, uint32_t) {
  Builder b("equal_depths", seed);
  b.width = b.height = 48;
  b.background[3] = 1.0;
  const double depths[3] = {3.0, 4.0, 5.5};
  for (int n = 0; n < 40; ++n) {
    double u = b.rng().uniform(4, 44), v = b.rng().uniform(4, 44);
    double z = depths[b.rng().below(3)];
    // Two to four copies at one spot, each with its own color and opacity
    int copies = 2 + int(b.rng().below(3));
    for (int c = 0; c < copies; ++c) {
      GenGaussian g = b.place(u, v, z, b.rng().uniform(4, 10), b.rng().uniform(1, 2));
      g.pos[2] = z;
      g.opacity = b.rng().uniform(0.4, 0.95);
      b.random_sh(g, 0.4, 0.05);
      b.gaussians.push_back(g);
    }
  }
  return b.finish();
}

Scene case_near_straddle(uint32_t seed, uint32_t) {
  Builder b("near_straddle", seed);
  b.width = b.height = 48;
  b.focal = 48;
  b.background[1] = 0.5;
  b.background[3] = 0.5;
  for (int n = 0; n < 120; ++n) {
    double z;
    do {
      z = b.rng().uniform(0.05, 0.8);
    } while (std::fabs(z - b.near_plane) < 0.01);
    GenGaussian g = b.place(b.rng().uniform(0, 48), b.rng().uniform(0, 48), z, 3, 1);
    double sigma = b.rng().uniform(0.01, 0.15);
    double aspect = b.rng().uniform(1, 3);
    g.scale[0] = sigma;
    g.scale[1] = sigma / aspect;
    g.scale[2] = sigma * b.rng().uniform(0.5, 1.5);
    g.opacity = b.rng().uniform(0.05, 0.35);
    b.random_sh(g, 0.3, 0.1);
    b.gaussians.push_back(g);
  }
  b.add_random(60, 1.5, 6, 3, 10, 0.3, 0.9);
  return b.finish();
}

Scene case_needles(uint32_t seed, uint32_t variant) {
  Builder b("needles", seed);
  b.width = b.height = 48;
  b.background[2] = 0.2;
  b.background[3] = 1.0;
  // variant 0 thin dilation, 1 default dilation, 2 the smallest legal dilation with milder
  // needles and a few Gaussians of zero size, whose determinant is the dilation squared
  b.dilation = variant == 1 ? 0.3 : variant == 2 ? 0x1.0p-10 : 0.02;
  double thin_lo = variant == 2 ? 1.5 : 2, thin_hi = variant == 2 ? 2 : 4;
  for (int n = 0; n < 150; ++n) {
    double z = b.rng().uniform(2, 8);
    GenGaussian g = b.place(b.rng().uniform(0, 48), b.rng().uniform(0, 48), z, 3, 1);
    double length = b.rng().uniform(5, 30) / 3.0 * z / b.focal;
    double thin = length * std::pow(10.0, -b.rng().uniform(thin_lo, thin_hi));
    g.scale[0] = length;
    g.scale[1] = thin;
    g.scale[2] = thin * b.rng().uniform(0.5, 2);
    g.opacity = b.rng().uniform(0.3, 1.0);
    b.random_sh(g, 0.3, 0.1);
    b.gaussians.push_back(g);
  }
  if (variant == 2) {
    for (int n = 0; n < 6; ++n) {
      GenGaussian g = b.place(b.rng().uniform(4, 44), b.rng().uniform(4, 44), 4, 3, 1);
      g.scale[0] = g.scale[1] = g.scale[2] = 0;
      b.gaussians.insert(b.gaussians.begin() + 20 * n, g);
    }
  }
  return b.finish();
}

Scene case_fullscreen(uint32_t seed, uint32_t) {
  Builder b("fullscreen", seed);
  b.width = b.height = 48;
  b.background[0] = 0.3;
  b.background[3] = 1.0;
  for (int n = 0; n < 12; ++n) {
    double z = b.rng().uniform(1.0, 6.0);
    GenGaussian g = b.place(b.rng().uniform(10, 38), b.rng().uniform(10, 38), z,
                            b.rng().uniform(120, 400), b.rng().uniform(1, 1.5));
    g.opacity = b.rng().uniform(0.08, 0.3);
    b.random_sh(g, 0.4, 0.1);
    b.gaussians.push_back(g);
  }
  b.add_random(60, 1.5, 8, 2, 10, 0.3, 1.0);
  // Large splats centered off screen, outside the guard band (culled) and inside it (drawn)
  const double offsets[4] = {-330, 378, -170, 218};
  for (int n = 0; n < 8; ++n) {
    double off = offsets[n % 4];
    double along = b.rng().uniform(8, 40);
    double u = n < 4 ? off : along, v = n < 4 ? along : off;
    GenGaussian g = b.place(u, v, b.rng().uniform(3, 6), b.rng().uniform(500, 700), 1);
    g.opacity = b.rng().uniform(0.2, 0.5);
    b.random_sh(g, 0.4, 0.1);
    b.gaussians.push_back(g);
  }
  return b.finish();
}

Scene case_long_lists(uint32_t seed, uint32_t variant) {
  Builder b("long_lists", seed);
  b.width = b.height = 32;
  b.views = 1;
  b.sh_degree = 0;
  b.background[3] = 1.0;
  // variant 0 passes the default build's sort entries, 1 stays under it
  uint32_t count = variant == 1 ? 2600 : 4400;
  for (uint32_t n = 0; n < count; ++n) {
    double z = b.rng().uniform(2, 10);
    GenGaussian g = b.place(b.rng().uniform(5, 11), b.rng().uniform(5, 11), z,
                            b.rng().uniform(4, 6), b.rng().uniform(1, 1.5));
    g.opacity = b.rng().uniform(0.01, 0.04);
    b.random_sh(g, 0.4, 0.1);
    b.gaussians.push_back(g);
  }
  b.add_random(60, 2, 10, 2, 8, 0.3, 1.0);
  b.keybuf_size = 512 * 1024;
  b.spill_size = spill_for_any_build(count + 60);
  return b.finish();
}

Scene case_band_split(uint32_t seed, uint32_t variant) {
  // variant 0 small key buffer and a band cap of 3 rows, 1 a cap of one row only, 2 small key
  // buffer only
  Builder probe("band_split", seed);
  auto fill = [](Builder& b) {
    b.width = b.height = 64;
    b.background[3] = 1.0;
    b.add_random(250, 2, 10, 2, 14, 0.3, 1.0, 8);
  };
  fill(probe);
  Scene wide = probe.finish();
  ModelResult sizes = run_model(scene_registers(wide), SceneMemory(wide).reader());

  Builder b("band_split", seed);
  fill(b);
  // The half keeps room for half as many keys again as the float64 coverage needs in the
  // fullest row, because the binner's conservative coverage adds keys.
  uint64_t half = std::max<uint64_t>(sizes.max_row_bytes * 3 / 2, 768);
  if (variant != 1) b.keybuf_size = uint32_t(round_up(2 * half, 512));
  if (variant == 0) b.band_cap = 3;
  if (variant == 1) b.band_cap = 1;
  b.strip_height = 2;
  return b.finish();
}

Scene case_termination_merge(uint32_t seed, uint32_t variant) {
  Builder b("termination_merge", seed);
  b.width = b.height = 32;
  b.views = 1;
  b.sh_degree = 1;
  b.background[3] = 1.0;
  // A long list behind many front splats of tile (0, 0). variant 1 makes the list need passes.
  uint32_t behind = variant == 1 ? 3000 : 650;
  for (uint32_t n = 0; n < 200; ++n) {
    GenGaussian g = b.place(b.rng().uniform(-2, 18), b.rng().uniform(-2, 18),
                            b.rng().uniform(1.0, 1.8), b.rng().uniform(5, 10), 1);
    g.opacity = b.rng().uniform(0.6, 1.0);
    b.random_sh(g, 0.4, 0.1);
    b.gaussians.push_back(g);
  }
  for (uint32_t n = 0; n < behind; ++n) {
    GenGaussian g = b.place(b.rng().uniform(3, 13), b.rng().uniform(3, 13), b.rng().uniform(3, 9),
                            b.rng().uniform(4, 8), 1.2);
    g.opacity = b.rng().uniform(0.3, 0.9);
    b.random_sh(g, 0.4, 0.1);
    b.gaussians.push_back(g);
  }
  // Shuffle so that index order does not follow depth order
  for (size_t n = b.gaussians.size(); n > 1; --n)
    std::swap(b.gaussians[n - 1], b.gaussians[b.rng().below(uint32_t(n))]);
  b.add_random(40, 2, 10, 2, 8, 0.3, 1.0);
  b.band_cap = 1;
  b.keybuf_size = 512 * 1024;
  b.spill_size = spill_for_any_build(200 + behind + 40);
  return b.finish();
}

// LONG LISTS
// Tile lists of exact lengths around S, the sort entries of variant bits 1:0. Bit 2 puts
// 16S + 1 keys in tile (2, 1), which needs a spill pass, and bit 3 keeps the first row
// only. Every band is one tile row.
Scene case_exact_lists(uint32_t seed, uint32_t variant) {
  uint32_t s = variant_entries(variant);
  Builder b("exact_lists", seed);
  b.width = 64;
  b.height = 48;
  b.views = 1;
  b.sh_degree = 0;
  b.rig.baseline = 0;
  b.background[2] = 0.2;
  b.background[3] = 1.0;
  b.band_cap = 1;
  b.strip_height = 1;
  std::vector<std::vector<uint32_t>> lists = {{s + 1, 2 * s, s, 40},
                                              {37, s - 1, variant & 4 ? 16 * s + 1 : 3 * s + 5, 20},
                                              {60, s + 1, 25, 0}};
  if (variant & 8) {
    b.height = 16;
    lists.resize(1);
  }
  uint32_t longest = 0;
  for (uint32_t ty = 0; ty < lists.size(); ++ty) {
    for (uint32_t tx = 0; tx < 4; ++tx) {
      b.add_tile_splats(tx, ty, lists[ty][tx], 2, 10, 0.01, 0.05);
      longest = std::max(longest, lists[ty][tx]);
    }
  }
  b.shuffle();
  b.keybuf_size = keybuf_for_rows(lists);
  b.spill_size = spill_for_any_build(longest);
  b.spill_guard = 4096;
  return b.finish();
}

// Tile (1, 1) holds a long list behind opaque splats, so it terminates while its keys stream
// from memory runs. Long lists come before it, after it and in the next band. Variant bits
// 1:0 pick S and bit 2 gives the terminating list 20S keys, which need a spill pass.
Scene case_spill_termination(uint32_t seed, uint32_t variant) {
  uint32_t s = variant_entries(variant);
  Builder b("spill_termination", seed);
  b.width = 64;
  b.height = 48;
  b.views = 1;
  b.sh_degree = 1;
  b.rig.baseline = 0;
  b.background[0] = 0.1;
  b.background[3] = 1.0;
  b.band_cap = 1;
  b.strip_height = 1;
  const uint32_t front = 160;
  for (uint32_t n = 0; n < front; ++n) {
    GenGaussian g = b.place(b.rng().uniform(16, 32), b.rng().uniform(16, 32),
                            b.rng().uniform(1.0, 1.8), b.rng().uniform(8, 14), 1);
    g.opacity = b.rng().uniform(0.6, 1.0);
    b.random_sh(g, 0.4, 0.1);
    b.gaussians.push_back(g);
  }
  std::vector<std::vector<uint32_t>> lists = {
      {20, s + 2, 15, 0},
      {s + 5, variant & 4 ? 20 * s : 3 * s + 11, 2 * s + 3, 30},
      {s + 9, 50, s + 1, 12}};
  uint32_t longest = 0;
  for (uint32_t ty = 0; ty < 3; ++ty) {
    for (uint32_t tx = 0; tx < 4; ++tx) {
      bool hidden = tx == 1 && ty == 1;
      b.add_tile_splats(tx, ty, lists[ty][tx], hidden ? 3 : 2, hidden ? 9 : 10, hidden ? 0.3 : 0.01,
                        hidden ? 0.9 : 0.05);
      lists[ty][tx] += front;
      longest = std::max(longest, lists[ty][tx]);
    }
  }
  b.shuffle();
  b.keybuf_size = keybuf_for_rows(lists);
  b.spill_size = spill_for_any_build(longest);
  b.spill_guard = 4096;
  return b.finish();
}

// A list of about 5,000 keys at S = 4,096, scaled to the S of variant bits 1:0, directly
// followed in tile order by one of about 400, twice in each of two bands.
Scene case_read_ahead(uint32_t seed, uint32_t variant) {
  uint32_t s = variant_entries(variant);
  Builder b("read_ahead", seed);
  b.width = 48;
  b.height = 32;
  b.views = 1;
  b.sh_degree = 0;
  b.rig.baseline = 0;
  b.background[1] = 0.1;
  b.background[3] = 1.0;
  b.band_cap = 1;
  b.strip_height = 1;
  uint32_t big = 5000 * s / 4096, small = 400 * s / 4096;
  std::vector<std::vector<uint32_t>> lists = {{big, small, big}, {small, big, small}};
  uint32_t longest = 0;
  for (uint32_t ty = 0; ty < 2; ++ty) {
    for (uint32_t tx = 0; tx < 3; ++tx) {
      b.add_tile_splats(tx, ty, lists[ty][tx], 2, 10, 0.01, 0.05);
      longest = std::max(longest, lists[ty][tx]);
    }
  }
  b.shuffle();
  b.keybuf_size = keybuf_for_rows(lists);
  b.spill_size = spill_for_any_build(longest);
  b.spill_guard = 4096;
  return b.finish();
}

// One 1440 x 1440 view whose tile (45, 45) holds all 524,288 Gaussians
Scene case_one_tile_all(uint32_t seed, uint32_t) {
  const uint32_t count = 524288, tile = 45;
  Builder b("one_tile_all", seed);
  b.width = b.height = 1440;
  b.views = 1;
  b.sh_degree = 0;
  b.rig.baseline = 0;
  b.background[3] = 1.0;
  b.add_tile_splats(tile, tile, count, 2, 10, 0.01, 0.05);
  std::vector<std::vector<uint32_t>> lists = {std::vector<uint32_t>(90, 0)};
  lists[0][tile] = count;
  b.keybuf_size = keybuf_for_rows(lists);
  b.spill_size = spill_for_any_build(count);
  b.spill_guard = 4096;
  return b.finish();
}

Scene case_fp32_records(uint32_t seed, uint32_t variant) {
  Builder b("fp32_records", seed);
  b.width = b.height = 48;
  b.rec_fp32 = true;
  b.sh_degree = variant == 1 ? 0 : 1;
  b.background[0] = 0.05;
  b.background[3] = 1.0;
  b.rig.rot = rotation_yx(-3.0, 1.0);
  b.add_random(150, 2, 10, 2, 12, 0.3, 1.0, 6);
  return b.finish();
}

Scene case_fp16_out(uint32_t seed, uint32_t) {
  Builder b("fp16_out", seed);
  b.width = 40;
  b.height = 40;
  b.out_fp16 = true;
  b.background[0] = 0.2;
  b.background[1] = 0.4;
  b.background[2] = 1.25;
  b.background[3] = 0.5;
  b.plane_pad[0] = 128;
  b.add_random(150, 2, 10, 2, 12, 0.3, 1.0, 6);
  return b.finish();
}

Scene case_one_view(uint32_t seed, uint32_t variant) {
  Builder b("one_view", seed);
  b.width = 64;
  b.height = 48;
  b.views = 1;
  b.background[3] = 1.0;
  b.add_random(200, 2, 10, 2, 12, 0.3, 1.0, 6);
  // variant 1 leaves view 1 with fields that would fail validation if view 1 were used
  if (variant == 1) {
    b.overrides.push_back({DGS_V_REC2D_LO(1), 0x40});
    b.overrides.push_back({DGS_V_COLOR_STRIDE(1), 0});
  }
  return b.finish();
}

Scene case_planes(uint32_t seed, uint32_t) {
  Builder b("planes", seed);
  b.width = b.height = 48;
  b.depth_en = true;
  b.trans_en = true;
  b.plane_pad[1] = 64;
  b.background[3] = 1.0;
  b.add_random(150, 2, 10, 2, 12, 0.2, 0.9, 6);
  return b.finish();
}

Scene case_nonfinite(uint32_t seed, uint32_t variant) {
  Builder b("nonfinite", seed);
  b.width = b.height = 48;
  b.rec_fp32 = variant == 1;
  b.sh_degree = 1;
  b.background[3] = 1.0;
  b.add_random(120, 2, 10, 2, 12, 0.3, 1.0, 4);
  uint32_t used_fields = 11 + 3 * 4;
  uint32_t all_fields = b.rec_fp32 ? 23 : 59;
  // Non-finite values in used fields, each record hit once
  for (uint32_t n = 0; n < 24; ++n) {
    uint32_t g = 5 * n;
    uint32_t f = b.rng().below(used_fields);
    b.patches.push_back({g, b.field_offset(f), b.field_bytes(b.nonfinite_bits(n))});
  }
  // Non-finite values past the job's SH degree or in reserved bytes are ignored
  for (uint32_t n = 0; n < 12; ++n) {
    uint32_t g = 5 * n + 2;
    if (used_fields < all_fields) {
      uint32_t f = used_fields + b.rng().below(all_fields - used_fields);
      b.patches.push_back({g, b.field_offset(f), b.field_bytes(b.nonfinite_bits(n + 2))});
    }
    b.patches.push_back({g + 1, 124, {0xFF, 0xFF, 0xFF, 0x7F}});
  }
  // Zero rotations
  for (uint32_t g : {3u, 41u, 77u}) {
    for (uint32_t f = 6; f < 10; ++f) b.patches.push_back({g, b.field_offset(f), b.field_bytes(0)});
  }
  return b.finish();
}

Scene case_cull_planes(uint32_t seed, uint32_t) {
  Builder b("cull_planes", seed);
  b.width = b.height = 48;
  b.background[3] = 1.0;
  b.plane_en = 0xD;
  double planes[4][4] = {{1, 0, 0, 1.0},          // keeps x >= -1
                         {0, 0, 1, -100},         // disabled, would cull everything
                         {0, 0, -1, 8},           // keeps z <= 8
                         {0.3, 0.8, 0.2, -0.2}};  // oblique
  std::memcpy(b.planes, planes, sizeof planes);
  b.add_random(220, 2, 10, 2, 12, 0.3, 1.0, 6);
  // Faint Gaussians that only the opacity test culls
  for (int n = 0; n < 12; ++n) {
    GenGaussian g =
        b.place(b.rng().uniform(30, 44), b.rng().uniform(4, 44), b.rng().uniform(2, 6), 8, 1);
    g.opacity = b.rng().uniform(0.001, 0.0035);
    b.random_sh(g, 0.3, 0.1);
    b.gaussians.push_back(g);
  }
  // Keep centers clear of the plane boundaries
  std::vector<GenGaussian> kept;
  for (const GenGaussian& g : b.gaussians) {
    bool close = false;
    for (int p = 0; p < 4; ++p) {
      double n = std::sqrt(planes[p][0] * planes[p][0] + planes[p][1] * planes[p][1] +
                           planes[p][2] * planes[p][2]);
      double d = planes[p][0] * g.pos[0] + planes[p][1] * g.pos[1] + planes[p][2] * g.pos[2] +
                 planes[p][3];
      if (std::fabs(d) / n < 0.02) close = true;
    }
    if (!close) kept.push_back(g);
  }
  b.gaussians = kept;
  return b.finish();
}

Scene case_back_to_back(uint32_t seed, uint32_t variant) {
  Builder b("back_to_back", seed);
  b.width = b.height = 48;
  b.background[2] = 0.15;
  b.background[3] = 1.0;
  b.tag = 0x100 + variant;
  b.add_random(180, 3, 9, 2, 12, 0.3, 1.0, 6);
  // The pose changes after the Gaussians are placed, so every variant has the same records
  // and the same memory layout.
  double step = double(variant);
  b.rig.rot = rotation_yx(4.0 * step, -2.0 * step);
  b.rig.center[0] = 0.15 * step;
  b.rig.center[1] = -0.05 * step;
  b.rig.center[2] = -0.3 * step;
  return b.finish();
}

// Variant 1 also writes the depth and transmittance planes.
Scene case_throughput(uint32_t seed, uint32_t variant) {
  Builder b("throughput", seed);
  b.width = b.height = 256;
  b.depth_en = b.trans_en = variant == 1;
  b.focal = 256;
  b.keybuf_size = 4u << 20;
  b.spill_size = 64 * 1024;
  for (int n = 0; n < 20000; ++n) {
    double u = b.rng().uniform(0, 256), v = b.rng().uniform(0, 256);
    double z = std::cbrt(b.rng().uniform(8, 1000));
    double radius = b.rng().uniform(3, 30);
    double aspect = b.rng().uniform(1, 3);
    GenGaussian g = b.place(u, v, z, radius, aspect);
    g.opacity = b.rng().uniform(0.3, 1.0);
    b.random_sh(g, 0.3, 0.1);
    b.gaussians.push_back(g);
  }
  return b.finish();
}

Scene case_keybuf_overflow(uint32_t seed, uint32_t) {
  Builder b("keybuf_overflow", seed);
  b.width = b.height = 48;
  b.background[3] = 1.0;
  b.add_random(150, 2, 10, 4, 14, 0.3, 1.0, 4);
  b.keybuf_size = 1024;
  return b.finish();
}

// DILATION BOUND
// Variant 0 renders at the smallest legal dilation, 2^-10. Axis-aligned needles of zero
// thickness lie on rows and columns of pixel centers, so that every pixel they cover is at
// the lanes' largest conic coefficient. Variant 1 leaves out these needles and variant 2 the
// needles at random angles. Variants 8 to 12 write an illegal dilation.
Scene case_dilation(uint32_t seed, uint32_t variant) {
  static const uint32_t kIllegal[5] = {0x3A7FFFFFu, 0x00000000u, 0xBF000000u, 0x7F800000u,
                                       0x7FC00000u};
  Builder b("dilation", seed);
  b.width = b.height = 48;
  b.views = 1;
  b.rig.baseline = 0;
  b.tag = 0x400 + variant;
  b.dilation = 0x1.0p-10;
  b.depth_en = true;
  b.trans_en = true;
  b.background[1] = 0.25;
  b.background[3] = 1.0;
  b.add_random(40, 3, 10, 3, 10, 0.2, 0.7);

  // Needles with their axis on a line of pixel centers, at depths whose binary32 projection
  // is exact
  for (int n = 0; n < (variant == 1 ? 0 : 48); ++n) {
    GenGaussian g{};
    double z = double(2 << b.rng().below(3));
    double along = b.rng().uniform(2, 44) - 24;
    double line = double(b.rng().below(48)) + 0.5 - 24;
    bool vertical = n % 2;
    g.pos[vertical ? 0 : 1] = line * z / b.focal;
    g.pos[vertical ? 1 : 0] = along * z / b.focal;
    g.pos[2] = z;
    g.rot[0] = 1;
    g.scale[vertical ? 1 : 0] = b.rng().uniform(1, 8) * z / b.focal;
    g.opacity = b.rng().uniform(0.3, 1.0);
    b.random_sh(g, 0.4, 0.1);
    b.gaussians.push_back(g);
  }

  // Needles at random angles, a thousandth of a pixel thick
  for (int n = 0; n < (variant == 2 ? 0 : 40); ++n) {
    double z = b.rng().uniform(2, 8);
    GenGaussian g = b.place(b.rng().uniform(0, 48), b.rng().uniform(0, 48), z, 3, 1);
    double length = b.rng().uniform(3, 20) / 3.0 * z / b.focal;
    g.scale[0] = length;
    g.scale[1] = g.scale[2] = 1e-3 * z / b.focal;
    g.opacity = b.rng().uniform(0.3, 1.0);
    b.random_sh(g, 0.3, 0.1);
    b.gaussians.push_back(g);
  }
  b.shuffle();
  if (variant >= 8 && variant < 13) b.overrides.push_back({DGS_DILATION, kIllegal[variant - 8]});
  return b.finish();
}

// Each variant breaks one validation rule of a small valid job.
Scene case_param_error(uint32_t seed, uint32_t variant) {
  Builder b("param_error", seed);
  b.width = b.height = 32;
  b.tag = 0x200 + variant;
  b.add_random(20, 2, 10, 2, 8, 0.3, 1.0);
  uint32_t cfg = 0x132;
  switch (variant % 14) {
    case 0:
      b.overrides.push_back({DGS_JOB_CFG, (cfg & ~3u) | 3u});
      break;
    case 1:
      b.overrides.push_back({DGS_JOB_CFG, (cfg & ~3u)});
      break;
    case 2:
      b.overrides.push_back({DGS_JOB_CFG, cfg | DGS_CFG_REC_FP32});
      break;
    case 3:
      b.overrides.push_back({DGS_VIEWPORT, 32u << 16});
      break;
    case 4:
      b.overrides.push_back({DGS_VIEWPORT, 1441u | (32u << 16)});
      break;
    case 5:
      b.overrides.push_back({DGS_GAUSS_COUNT, 0});
      break;
    case 6:
      b.overrides.push_back({DGS_GAUSS_COUNT, 524289});
      break;
    case 7:
      b.overrides.push_back({DGS_SCENE_BASE_LO, 0x10020});
      break;
    case 8:
      b.overrides.push_back({DGS_V_REC2D_LO(1), 0x20200});
      break;
    case 9:
      b.overrides.push_back({DGS_KEYBUF_SIZE, 768});
      break;
    case 10:
      b.overrides.push_back({DGS_SPILL_SIZE, 0});
      break;
    case 11:
      b.overrides.push_back({DGS_V_COLOR_STRIDE(0), 64});
      break;
    case 12:
      b.overrides.push_back({DGS_TILING, 0x00C00000});
      break;
    default:
      b.overrides.push_back({DGS_KEYBUF_BASE_LO, 0x40080});
      break;
  }
  return b.finish();
}

// SH DEGREES
// The variant is the job's SH degree. Every variant has the same records and layout, and the
// higher coefficients are as large as the DC term so that each degree changes the color.
Scene case_sh_degrees(uint32_t seed, uint32_t variant) {
  Builder b("sh_degrees", seed);
  b.width = b.height = 40;
  b.sh_degree = variant & 3;
  b.tag = 0x500 + (variant & 3);
  b.background[1] = 0.1;
  b.background[3] = 1.0;
  b.rig.rot = rotation_yx(6.0, -4.0);
  b.add_random(120, 1.5, 6, 2, 12, 0.3, 1.0, 6);
  for (GenGaussian& g : b.gaussians) b.random_sh(g, 0.4, 0.35);
  return b.finish();
}

// OUTPUT FORMATS
// Variant bit 0 renders one view, bit 1 FP16 color, bit 2 the depth plane and bit 3 the
// transmittance plane.
Scene case_formats(uint32_t seed, uint32_t variant) {
  Builder b("formats", seed);
  b.width = 40;
  b.height = 36;
  b.views = (variant & 1) ? 1 : 2;
  b.out_fp16 = (variant & 2) != 0;
  b.depth_en = (variant & 4) != 0;
  b.trans_en = (variant & 8) != 0;
  b.tag = 0x600 + variant;
  b.background[0] = 0.2;
  b.background[2] = b.out_fp16 ? 1.25 : 0.6;
  b.background[3] = 0.75;
  b.plane_pad[0] = 128;
  b.plane_pad[2] = 64;
  b.add_random(120, 2, 10, 2, 12, 0.2, 1.0, 6);
  return b.finish();
}

// TERMINATION POINTS
// One view at T_TERM = 0.5. An opaque splat centered on tile (0, 0), (4, 0) or (8, 0)
// covers that whole tile with alpha of at least 0.6, so every pixel is done at it. Faint
// fillers inside the tile put it first in the list, in the middle or last. The fillers
// reach no farther than 5 pixels from the tile center, and the opaque splats reach 32
// pixels, so no test tile sees another one's opaque splat. Variants 1, 2 and 3 keep only
// the first, middle or last opaque splat. Variant 4 keeps the first, with 100 fillers behind
// it, more than a terminated tile may evaluate late.
Scene case_termination_points(uint32_t seed, uint32_t variant) {
  Builder b("termination_points", seed);
  b.width = 144;
  b.height = 32;
  b.views = 1;
  b.rig.baseline = 0;
  b.t_term = 0.5;
  b.background[0] = 0.3;
  b.background[3] = 1.0;
  auto opaque = [&](uint32_t tx, double z) {
    if (variant == 4 ? tx != 0 : variant != 0 && 4 * (variant - 1) != tx) return;
    GenGaussian g = b.place(16.0 * tx + 8, 8, z, 32, 1);
    g.opacity = 1.0;
    b.random_sh(g, 0.4, 0.1);
    b.gaussians.push_back(g);
  };
  opaque(0, 1.5);
  b.add_tile_splats(0, 0, variant == 4 ? 100 : 12, 2, 9, 0.05, 0.1);
  b.add_tile_splats(4, 0, 3, 2, 4, 0.05, 0.1);
  opaque(4, 5);
  b.add_tile_splats(4, 0, 12, 6, 9, 0.05, 0.1);
  b.add_tile_splats(8, 0, 6, 2, 9, 0.05, 0.1);
  opaque(8, 9.8);
  // tiles of the second row end their lists without terminating
  for (uint32_t tx = 0; tx < 9; ++tx) b.add_tile_splats(tx, 1, 4, 2, 9, 0.2, 0.6);
  b.shuffle();
  return b.finish();
}

// ABORT
// Two views of a small scene, one band per view, for aborts at each phase of a job.
Scene case_abort_phases(uint32_t seed, uint32_t) {
  Builder b("abort_phases", seed);
  b.width = b.height = 48;
  b.tag = 0x700;
  b.background[2] = 0.25;
  b.background[3] = 1.0;
  b.rig.rot = rotation_yx(-2.0, 1.0);
  b.add_random(160, 2, 10, 2, 12, 0.3, 1.0, 6);
  return b.finish();
}

// JOB AFTER A TERMINATED LAST TILE
// One view at T_TERM = 0.5, where an opaque splat centered on a tile covers it with alpha of at
// least 0.6 and so completes every pixel. Variant 0 is one tile whose opaque splat is the last
// of its list, variant 1 one tile whose opaque splat comes first with 30 fillers behind it, and
// variant 2 a stereo view of 3 x 3 tiles that all terminate with fillers behind. Variant 8 is
// the job that follows: faint splats that terminate no tile, 40 of them in tile (0, 0), with
// its buffers above those of the other variants so that both jobs can be queued.
Scene case_term_last(uint32_t seed, uint32_t variant) {
  Builder b("term_last", seed);
  b.views = variant == 2 || variant == 8 ? 2 : 1;
  b.width = b.height = variant < 2 ? 16 : 48;
  b.rig.baseline = 0;
  b.tag = 0x900 + variant;
  b.background[1] = 0.3;
  b.background[3] = 1.0;
  if (variant == 8) {
    b.memory_start = 0x1000000;
    b.add_tile_splats(0, 0, 40, 2, 9, 0.02, 0.05);
    b.add_random(60, 2, 10, 2, 10, 0.05, 0.3);
    b.shuffle();
    return b.finish();
  }
  b.t_term = 0.5;
  auto opaque = [&](uint32_t tx, uint32_t ty, double z) {
    GenGaussian g = b.place(16.0 * tx + 8, 16.0 * ty + 8, z, 32, 1);
    g.opacity = 1.0;
    b.random_sh(g, 0.4, 0.1);
    b.gaussians.push_back(g);
  };
  if (variant == 0) {
    b.add_tile_splats(0, 0, 12, 2, 4, 0.05, 0.1);
    opaque(0, 0, 6);
  } else {
    uint32_t tiles = variant == 1 ? 1 : 3;
    for (uint32_t ty = 0; ty < tiles; ++ty) {
      for (uint32_t tx = 0; tx < tiles; ++tx) {
        opaque(tx, ty, b.rng().uniform(1.2, 1.6));
        b.add_tile_splats(tx, ty, 30, 2, 9, 0.05, 0.1);
      }
    }
  }
  b.shuffle();
  return b.finish();
}

// LANE WORDS NEAR THEIR WIDTH
// K_SIGMA = 3.32 puts the support level just below 2^(K+9) for every splat whose scale K is set
// by the support level, which is every splat of more than about 15 pixels sigma. Such splats
// cross tiles at their support edge, where the polynomial reaches the support level at the
// pixel nearest the mean and more at the tile origin, the farther corner when the mean lies
// below and to the right. Variant 0 places round and elongated splats of 15 to 60 pixels
// sigma over the viewport widened by 80 pixels, with means at the lower right of tiles, and a
// few of 100 to 200 pixels sigma centered up to 250 pixels outside the viewport. All three
// planes are written.
Scene case_lane_words(uint32_t seed, uint32_t) {
  Builder b("lane_words", seed);
  b.width = b.height = 64;
  b.views = 1;
  b.rig.baseline = 0;
  b.k_sigma = 3.32;
  b.depth_en = true;
  b.trans_en = true;
  b.background[2] = 0.2;
  b.background[3] = 1.0;
  auto add = [&](double u, double v, double sigma, double aspect, double opacity) {
    GenGaussian g = b.place(u, v, b.rng().uniform(2, 9), 3 * sigma, aspect);
    g.opacity = opacity;
    b.random_sh(g, 0.4, 0.1);
    b.gaussians.push_back(g);
  };
  for (int n = 0; n < 48; ++n) {
    double u = 16.0 * b.rng().below(10) - 80 + b.rng().uniform(15, 16);
    double v = 16.0 * b.rng().below(10) - 80 + b.rng().uniform(15, 16);
    add(u, v, b.rng().uniform(15, 60), n % 3 == 0 ? b.rng().uniform(1.5, 3) : 1,
        b.rng().uniform(0.05, 0.25));
  }
  const double outside[4][2] = {{-250, 20}, {310, 40}, {30, -220}, {50, 290}};
  for (const auto& spot : outside) add(spot[0], spot[1], b.rng().uniform(100, 200), 1, 0.3);
  b.shuffle();
  return b.finish();
}

struct CaseEntry {
  const char* name;
  Scene (*make)(uint32_t, uint32_t);
};

const CaseEntry kCases[] = {
    {"smoke", case_smoke},
    {"equal_depths", case_equal_depths},
    {"near_straddle", case_near_straddle},
    {"needles", case_needles},
    {"fullscreen", case_fullscreen},
    {"long_lists", case_long_lists},
    {"band_split", case_band_split},
    {"termination_merge", case_termination_merge},
    {"fp32_records", case_fp32_records},
    {"fp16_out", case_fp16_out},
    {"one_view", case_one_view},
    {"planes", case_planes},
    {"nonfinite", case_nonfinite},
    {"cull_planes", case_cull_planes},
    {"back_to_back", case_back_to_back},
    {"throughput", case_throughput},
    {"keybuf_overflow", case_keybuf_overflow},
    {"dilation", case_dilation},
    {"param_error", case_param_error},
    {"exact_lists", case_exact_lists},
    {"spill_termination", case_spill_termination},
    {"read_ahead", case_read_ahead},
    {"one_tile_all", case_one_tile_all},
    {"sh_degrees", case_sh_degrees},
    {"formats", case_formats},
    {"termination_points", case_termination_points},
    {"abort_phases", case_abort_phases},
    {"term_last", case_term_last},
    {"lane_words", case_lane_words},
};

}  // namespace

// SCENE ACCESS

uint16_t fp16_from_double(double v) {
  uint16_t sign = std::signbit(v) ? 0x8000u : 0;
  if (std::isnan(v)) return 0x7E00u;
  double a = std::fabs(v);
  if (std::isinf(a)) return sign | 0x7C00u;
  if (a < 0x1.0p-14) return uint16_t(sign | uint32_t(std::nearbyint(a * 0x1.0p24)));
  int exp;
  std::frexp(a, &exp);
  double rounded = std::ldexp(std::nearbyint(std::ldexp(a, 11 - exp)), exp - 11);
  if (rounded >= 65536.0) return sign | 0x7C00u;
  std::frexp(rounded, &exp);
  uint32_t frac = uint32_t(std::ldexp(rounded, 11 - exp)) & 0x3FFu;
  return uint16_t(sign | (uint32_t(exp - 1 + 15) << 10) | frac);
}

RegMap scene_registers(const Scene& scene) {
  RegMap regs;
  for (const auto& w : scene.reg_writes) regs[w.first] = w.second;
  return regs;
}

SceneMemory::SceneMemory(const Scene& scene) {
  uint64_t end = 0;
  for (const auto& region : scene.mem_init)
    end = std::max(end, region.first + region.second.size());
  bytes_ = std::make_shared<std::vector<uint8_t>>(end, 0);
  for (const auto& region : scene.mem_init)
    std::copy(region.second.begin(), region.second.end(), bytes_->begin() + region.first);
}

uint8_t SceneMemory::read(uint64_t addr) const {
  return addr < bytes_->size() ? (*bytes_)[addr] : 0;
}

ReadFn SceneMemory::reader() const {
  std::shared_ptr<std::vector<uint8_t>> bytes = bytes_;
  return [bytes](uint64_t addr) -> uint8_t { return addr < bytes->size() ? (*bytes)[addr] : 0; };
}

std::vector<std::string> scene_names() {
  std::vector<std::string> names;
  for (const CaseEntry& c : kCases) names.push_back(c.name);
  return names;
}

Scene make_scene(const std::string& name, uint32_t seed, uint32_t variant) {
  for (const CaseEntry& c : kCases)
    if (name == c.name) return c.make(seed, variant);
  throw std::invalid_argument("unknown scene " + name);
}

}  // namespace dgs

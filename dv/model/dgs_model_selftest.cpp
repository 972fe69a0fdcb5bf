#include <algorithm>
#include <cfloat>
#include <cmath>
#include <cstdarg>
#include <cstdio>
#include <cstring>
#include <set>
#include <string>
#include <vector>

#include "dgs_model.h"
#include "dgs_regs.h"
#include "dgs_scene.h"

namespace {

int failures = 0;
int checks = 0;

void report(bool ok, const char* name, const char* format = "", ...) {
  ++checks;
  char detail[512];
  va_list args;
  va_start(args, format);
  std::vsnprintf(detail, sizeof detail, format, args);
  va_end(args);
  std::printf("%s %s%s%s\n", ok ? "PASS" : "FAIL", name, detail[0] ? ": " : "", detail);
  if (!ok) ++failures;
}

uint32_t bits_of(float f) {
  uint32_t b;
  std::memcpy(&b, &f, 4);
  return b;
}

float float_of(uint32_t b) {
  float f;
  std::memcpy(&f, &b, 4);
  return f;
}

// BINARY32 BY DOUBLE ARITHMETIC
// Products of two binary32 values are exact in binary64 and a binary64 sum rounded to
// binary32 equals the binary32 sum, so each step rounds once.
float round32(double x) {
  float f = float(x);
  if (std::isnan(f)) return float_of(0x7FC00000u);
  if (f != 0 && std::fabs(f) < FLT_MIN) return std::copysign(0.0f, f);
  return f;
}

float operand32(uint32_t b) {
  if ((b & 0x7F800000u) == 0) b &= 0x80000000u;
  return float_of(b);
}

uint32_t reference_depth_bits(const uint32_t row[4], const uint32_t pos[3]) {
  double m[4], p[3];
  for (int k = 0; k < 4; ++k) m[k] = operand32(row[k]);
  for (int k = 0; k < 3; ++k) p[k] = operand32(pos[k]);
  float p0 = round32(m[0] * p[0]);
  float p1 = round32(m[1] * p[1]);
  float s01 = round32(double(p0) + double(p1));
  float p2 = round32(m[2] * p[2]);
  float s012 = round32(double(s01) + double(p2));
  return bits_of(round32(double(s012) + m[3]));
}

// DEPTH KEY ARITHMETIC
void check_depth_key() {
  // A fused multiply-add of m1*py + p0 gives 3*2^-24 + 2^-35 instead of 2^-22.
  uint32_t row[4] = {bits_of(1.0f + 0x1.0p-12f), bits_of(-(1.0f + 0x1.0p-11f)), 0, 0};
  uint32_t pos[3] = {bits_of(1.0f + 0x1.0p-12f + 0x1.0p-23f), bits_of(1.0f), 0};
  uint32_t got = dgs::fp32_depth_bits(row, pos);
  report(got == bits_of(0x1.0p-22f) && dgs::depth_key_is_unfused(),
         "depth key has no fused multiply-add", "got 0x%08x, want 0x%08x", got,
         bits_of(0x1.0p-22f));

  uint64_t state = 12345;
  auto next = [&]() {
    state = state * 6364136223846793005ull + 1442695040888963407ull;
    return uint32_t(state >> 32);
  };
  auto random_float = [&]() {
    switch (next() % 4) {
      case 0:
        return next();  // any pattern
      case 1:
        return bits_of(float(int32_t(next()) % 64) / 8);  // small exact values
      case 2:
        return (next() & 0x807FFFFFu) | (uint32_t(112 + next() % 32) << 23);
      default:
        return (next() & 0x80FFFFFFu) | 0x3F000000u;  // near one
    }
  };
  int mismatches = 0;
  for (int n = 0; n < 2000000; ++n) {
    uint32_t r[4], p[3];
    for (auto& v : r) v = random_float();
    for (auto& v : p) v = random_float();
    uint32_t a = dgs::fp32_depth_bits(r, p), b = reference_depth_bits(r, p);
    if (a != b && !(std::isnan(float_of(a)) && std::isnan(float_of(b)))) ++mismatches;
  }
  report(mismatches == 0, "depth key matches double-emulated binary32 on 2M vectors",
         "%d mismatches", mismatches);
}

// HAND-BUILT JOBS
struct Job {
  dgs::RegMap regs;
  std::vector<uint8_t> memory = std::vector<uint8_t>(0x40000, 0);
  uint32_t count = 0;

  Job(uint32_t width, uint32_t height, double fx, double cx, double cy) {
    regs[DGS_JOB_CFG] = 1 | DGS_CFG_REC_FP32 | DGS_CFG_COLOR_EN;  // one view, SH degree 0
    regs[DGS_SCENE_BASE_LO] = 0x1000;
    regs[DGS_VIEWPORT] = width | (height << 16);
    regs[DGS_KEYBUF_BASE_LO] = 0x10000;
    regs[DGS_KEYBUF_SIZE] = 0x10000;
    regs[DGS_SPILL_BASE_LO] = 0x20000;
    regs[DGS_SPILL_SIZE] = 0x1000;
    regs[DGS_V_REC2D_LO(0)] = 0x8000;
    regs[DGS_V_COLOR_LO(0)] = 0x30000;
    regs[DGS_V_COLOR_STRIDE(0)] = ((width + 15) / 16) * 64;
    for (int r = 0; r < 3; ++r) regs[DGS_V_MAT(0, r, r)] = bits_of(1.0f);
    regs[DGS_V_FX(0)] = regs[DGS_V_FY(0)] = bits_of(float(fx));
    regs[DGS_V_CX(0)] = bits_of(float(cx));
    regs[DGS_V_CY(0)] = bits_of(float(cy));
  }
  void add(const float pos[3], float scale, float opacity, const float dc[3]) {
    float fields[23] = {pos[0], pos[1], pos[2], scale,   scale, scale, 1,
                        0,      0,      0,      opacity, dc[0], dc[1], dc[2]};
    std::memcpy(&memory[0x1000 + 128 * count], fields, sizeof fields);
    ++count;
    regs[DGS_GAUSS_COUNT] = count;
  }
  dgs::ModelResult run() const {
    std::vector<uint8_t> image = memory;
    return dgs::run_model(
        regs, [image](uint64_t a) -> uint8_t { return a < image.size() ? image[a] : 0; });
  }
};

void check_single_gaussian() {
  Job job(32, 32, 32, 16.5, 16.5);
  job.regs[DGS_BG(0)] = bits_of(0.2f);
  job.regs[DGS_BG(1)] = bits_of(0.4f);
  job.regs[DGS_BG(2)] = bits_of(0.6f);
  const float pos[3] = {0, 0, 4};
  const float dc[3] = {1.0f, 0.0f, -1.0f};
  job.add(pos, 0.25f, 1.0f, dc);
  dgs::ModelResult r = job.run();
  const dgs::ViewResult& v = r.view[0];

  const double c0 = 0.28209479177387814;
  double color[3] = {c0 + 0.5, 0.5, 0.5 - c0};
  double bg[3] = {double(0.2f), double(0.4f), double(0.6f)};
  double cap = double(float_of(0x3F7D70A4u));
  double variance = 4.0 + double(float_of(0x3E99999Au));  // (32 * 0.25 / 4)^2 + dilation
  double worst = 0;
  auto expect = [&](int x, int y, double alpha) {
    size_t at = size_t(y) * 32 + x;
    for (int c = 0; c < 3; ++c)
      worst = std::max(worst,
                       std::fabs(v.color[4 * at + c] - (color[c] * alpha + (1 - alpha) * bg[c])));
    worst = std::max(worst, std::fabs(v.color[4 * at + 3] - alpha));
    worst = std::max(worst, std::fabs(v.trans[at] - (1 - alpha)));
    worst = std::max(worst, std::fabs(v.depth[at] - (alpha > 0 ? 4.0 : 0.0)));
  };
  expect(16, 16, cap);
  expect(17, 16, std::exp(-0.5 / variance));
  expect(16, 14, std::exp(-0.5 * 4 / variance));
  expect(18, 18, std::exp(-0.5 * 8 / variance));
  expect(23, 16, 0.0);  // q = 49 / 4.3 is past k^2
  report(r.status == DGS_STATUS_OK && worst < 1e-12, "single opaque Gaussian closed form",
         "status %u, worst error %.3g", r.status, worst);
  report(r.keys_min == 4 && r.pairs_model == 4 && r.projected == 1 && r.culled == 0,
         "single Gaussian counters", "keys %llu pairs %llu", (unsigned long long)r.keys_min,
         (unsigned long long)r.pairs_model);
}

// Two Gaussians 1e-7 apart at depth 4 share one binary32 key, so index order decides.
void check_equal_key_order() {
  Job job(32, 32, 32, 16.5, 16.5);
  job.regs[DGS_V_MAT(0, 2, 0)] = bits_of(1.0f);  // z = x + z
  const float far_pos[3] = {1e-7f, 0, 4};
  const float near_pos[3] = {0, 0, 4};
  const float red[3] = {1.5f, -1.5f, -1.5f};
  const float blue[3] = {-1.5f, -1.5f, 1.5f};
  job.add(far_pos, 0.25f, 0.5f, red);    // index 0, float64 depth 4 + 1e-7
  job.add(near_pos, 0.25f, 0.5f, blue);  // index 1, float64 depth 4
  dgs::ModelResult r = job.run();

  std::vector<dgs::Splat> splats[2];
  dgs::JobParams params = dgs::parse_job(job.regs);
  std::vector<uint8_t> image = job.memory;
  dgs::project_job(
      params, [&](uint64_t a) { return image[a]; }, splats, nullptr);
  bool setup =
      splats[0][0].depth_bits == splats[0][1].depth_bits && splats[0][0].z > splats[0][1].z;

  auto channel = [](double dc) {
    return std::min(std::max(0.28209479177387814 * dc + 0.5, 0.0), 1.0);
  };
  size_t at = 16 * 32 + 16;
  double alpha_first = 0.5 * std::exp(-0.5 * splats[0][0].a * std::pow(16.5 - splats[0][0].u, 2));
  double alpha_second = 0.5 * std::exp(-0.5 * splats[0][1].a * std::pow(16.5 - splats[0][1].u, 2));
  double index_order =
      channel(red[0]) * alpha_first + channel(blue[0]) * alpha_second * (1 - alpha_first);
  double depth_order =
      channel(blue[0]) * alpha_second + channel(red[0]) * alpha_first * (1 - alpha_second);
  double got = r.view[0].color[4 * at];
  report(setup && std::fabs(got - index_order) < 1e-9 && std::fabs(got - depth_order) > 1e-3,
         "equal binary32 depth keys blend in index order",
         "keys equal %d, red %.9f, index order %.9f, float64 depth order %.9f", setup, got,
         index_order, depth_order);
}

// SH BASIS
// The real SH basis is orthonormal over the sphere. Gauss-Legendre nodes in z and even
// steps in azimuth integrate every product of two basis functions exactly.
void check_sh_orthonormal() {
  const int nodes = 8, steps = 16;
  double z_node[nodes], z_weight[nodes];
  for (int i = 0; i < nodes; ++i) {
    double z = std::cos(3.14159265358979323846 * (i + 0.75) / (nodes + 0.5));
    for (int iter = 0; iter < 100; ++iter) {
      double p0 = 1, p1 = z;
      for (int k = 2; k <= nodes; ++k) {
        double p2 = ((2 * k - 1) * z * p1 - (k - 1) * p0) / k;
        p0 = p1;
        p1 = p2;
      }
      double dp = nodes * (z * p1 - p0) / (z * z - 1);
      z -= p1 / dp;
      if (iter == 99) z_weight[i] = 2 / ((1 - z * z) * dp * dp);
    }
    z_node[i] = z;
  }
  double gram[16][16] = {};
  for (int i = 0; i < nodes; ++i)
    for (int k = 0; k < steps; ++k) {
      double phi = 2 * 3.14159265358979323846 * k / steps,
             rho = std::sqrt(1 - z_node[i] * z_node[i]);
      double d[3] = {rho * std::cos(phi), rho * std::sin(phi), z_node[i]};
      double y[16];
      dgs::sh_basis(d, y);
      double w = z_weight[i] * 2 * 3.14159265358979323846 / steps;
      for (int a = 0; a < 16; ++a)
        for (int b = 0; b < 16; ++b) gram[a][b] += w * y[a] * y[b];
    }
  double worst = 0;
  for (int a = 0; a < 16; ++a)
    for (int b = 0; b < 16; ++b)
      worst = std::max(worst, std::fabs(gram[a][b] - (a == b ? 1.0 : 0.0)));
  report(worst < 1e-12, "SH basis is orthonormal", "worst Gram error %.3g", worst);
}

// View direction from a rotated camera away from the origin. Channel r takes Y1, g takes
// Y2 and b takes Y3, so the color reads back the direction in world space.
void check_sh_direction() {
  Job job(32, 32, 32, 16.5, 16.5);
  job.regs[DGS_JOB_CFG] = 1 | DGS_CFG_REC_FP32 | DGS_CFG_COLOR_EN | (1u << DGS_CFG_SH_SHIFT);
  double yaw = 0.5, pitch = -0.3;
  double ry[3][3] = {
      {std::cos(yaw), 0, std::sin(yaw)}, {0, 1, 0}, {-std::sin(yaw), 0, std::cos(yaw)}};
  double rx[3][3] = {
      {1, 0, 0}, {0, std::cos(pitch), -std::sin(pitch)}, {0, std::sin(pitch), std::cos(pitch)}};
  double rot[3][3] = {};
  for (int i = 0; i < 3; ++i)
    for (int j = 0; j < 3; ++j)
      for (int k = 0; k < 3; ++k) rot[i][j] += rx[i][k] * ry[k][j];
  float rot32[3][3];
  for (int i = 0; i < 3; ++i)
    for (int j = 0; j < 3; ++j) rot32[i][j] = float(rot[i][j]);
  const double center[3] = {1, 2, -3};
  for (int r = 0; r < 3; ++r) {
    double t = 0;
    for (int c = 0; c < 3; ++c) {
      job.regs[DGS_V_MAT(0, r, c)] = bits_of(rot32[r][c]);
      t -= double(rot32[r][c]) * center[c];
    }
    job.regs[DGS_V_MAT(0, r, 3)] = bits_of(float(t));
  }
  // The camera center the job sees, from the rounded matrix
  double seen[3];
  for (int c = 0; c < 3; ++c) {
    seen[c] = 0;
    for (int r = 0; r < 3; ++r)
      seen[c] -= double(rot32[r][c]) * double(float_of(job.regs[DGS_V_MAT(0, r, 3)]));
  }
  float pos[3];
  for (int c = 0; c < 3; ++c) pos[c] = float(center[c] + 4 * rot[2][c]);
  float record[23] = {pos[0], pos[1], pos[2], 0.25f, 0.25f, 0.25f, 1, 0, 0, 0, 1.0f};
  record[11 + 3 * 1 + 0] = 0.5f;  // Y1 into red
  record[11 + 3 * 2 + 1] = 0.5f;  // Y2 into green
  record[11 + 3 * 3 + 2] = 0.5f;  // Y3 into blue
  std::memcpy(&job.memory[0x1000], record, sizeof record);
  job.count = 1;
  job.regs[DGS_GAUSS_COUNT] = 1;
  dgs::ModelResult r = job.run();

  double d[3], n = 0;
  for (int c = 0; c < 3; ++c) {
    d[c] = double(pos[c]) - seen[c];
    n += d[c] * d[c];
  }
  for (double& v : d) v /= std::sqrt(n);
  const double c1 = 0.4886025119029199;
  double want[3] = {0.5 - 0.5 * c1 * d[1], 0.5 + 0.5 * c1 * d[2], 0.5 - 0.5 * c1 * d[0]};
  size_t at = 16 * 32 + 16;
  double alpha = r.view[0].color[4 * at + 3], worst = 0;
  for (int c = 0; c < 3; ++c)
    worst = std::max(worst, std::fabs(r.view[0].color[4 * at + c] - alpha * want[c]));
  report(r.status == DGS_STATUS_OK && std::fabs(alpha - double(float_of(0x3F7D70A4u))) < 1e-9 &&
             worst < 1e-9,
         "SH color follows the world-space view direction", "alpha %.9f, worst error %.3g", alpha,
         worst);
}

// KEY-BUFFER FIT
// One Gaussian covering every tile of a one-view job. Each list takes 64 bytes and a row
// of T tiles takes its table rounded up to 64 bytes, so the fit is known exactly.
void check_keybuf_fit() {
  struct Case {
    uint32_t width, keybuf;
    uint32_t status;
    uint64_t bands;
  } cases[] = {{32, 512, DGS_STATUS_OK, 2},      // rows of 192 bytes, two rows need 320
               {64, 512, DGS_STATUS_KEYBUF, 0},  // a row of 320 bytes
               {64, 1024, DGS_STATUS_OK, 2},     // two rows need 576
               {64, 1536, DGS_STATUS_OK, 1}};
  int wrong = 0;
  for (const Case& c : cases) {
    Job job(c.width, 32, 32, c.width / 2.0, 16);
    job.regs[DGS_KEYBUF_SIZE] = c.keybuf;
    const float pos[3] = {0, 0, 4};
    const float dc[3] = {0, 0, 0};
    job.add(pos, 3.0f, 0.5f, dc);
    dgs::ModelResult r = job.run();
    uint64_t tiles = (c.width / 16) * 2;
    if (r.keys_min != tiles || r.status != c.status ||
        (c.status == DGS_STATUS_OK && r.bands != c.bands)) {
      std::printf("  width %u key buffer %u: keys %llu status %u bands %llu\n", c.width, c.keybuf,
                  (unsigned long long)r.keys_min, r.status, (unsigned long long)r.bands);
      ++wrong;
    }
  }
  report(wrong == 0, "key-buffer fit and band count of a single large splat");
}

// INDEPENDENT PROJECTION
// Sigma_2 is formed as T Sigma T^T with T = J W, the conic by a plain 2x2 inverse.
struct Projected {
  bool valid;
  double u, v, z, conic[3], extent;
};

Projected reference_projection(const dgs::JobParams& job, int view, const double pos[3],
                               const double scale[3], const double q[4]) {
  Projected out{};
  const double* m = job.view[view].matrix;
  double p[3];
  for (int r = 0; r < 3; ++r)
    p[r] = m[4 * r] * pos[0] + m[4 * r + 1] * pos[1] + m[4 * r + 2] * pos[2] + m[4 * r + 3];
  out.z = p[2];
  double fx = job.view[view].fx, fy = job.view[view].fy;
  out.u = fx * p[0] / p[2] + job.view[view].cx;
  out.v = fy * p[1] / p[2] + job.view[view].cy;
  double n = std::sqrt(q[0] * q[0] + q[1] * q[1] + q[2] * q[2] + q[3] * q[3]);
  double w = q[0] / n, x = q[1] / n, y = q[2] / n, z = q[3] / n;
  double rot[3][3] = {{w * w + x * x - y * y - z * z, 2 * (x * y - w * z), 2 * (x * z + w * y)},
                      {2 * (x * y + w * z), w * w - x * x + y * y - z * z, 2 * (y * z - w * x)},
                      {2 * (x * z - w * y), 2 * (y * z + w * x), w * w - x * x - y * y + z * z}};
  double jac[2][3] = {{fx / p[2], 0, -fx * p[0] / (p[2] * p[2])},
                      {0, fy / p[2], -fy * p[1] / (p[2] * p[2])}};
  double t[2][3] = {};
  for (int i = 0; i < 2; ++i)
    for (int j = 0; j < 3; ++j)
      for (int k = 0; k < 3; ++k) t[i][j] += jac[i][k] * m[4 * k + j];
  // T R S, then (T R S)(T R S)^T
  double trs[2][3] = {};
  for (int i = 0; i < 2; ++i)
    for (int j = 0; j < 3; ++j) {
      for (int k = 0; k < 3; ++k) trs[i][j] += t[i][k] * rot[k][j];
      trs[i][j] *= scale[j];
    }
  double s[2][2] = {};
  for (int i = 0; i < 2; ++i)
    for (int j = 0; j < 2; ++j)
      for (int k = 0; k < 3; ++k) s[i][j] += trs[i][k] * trs[j][k];
  s[0][0] += job.dilation;
  s[1][1] += job.dilation;
  double det = s[0][0] * s[1][1] - s[0][1] * s[1][0];
  out.valid = det > 0;
  out.conic[0] = s[1][1] / det;   // inverse xx
  out.conic[1] = -s[0][1] / det;  // inverse xy
  out.conic[2] = s[0][0] / det;   // inverse yy
  double mid = 0.5 * (s[0][0] + s[1][1]);
  out.extent = job.k_sigma * std::sqrt(mid + std::sqrt(std::max(0.1, mid * mid - det)));
  return out;
}

double record_field(const dgs::JobParams& job, const dgs::ReadFn& read, uint32_t g, uint32_t f) {
  uint64_t base = job.scene_base + 128ull * g;
  if (job.rec_fp32) {
    uint32_t b = 0;
    for (int k = 0; k < 4; ++k) b |= uint32_t(read(base + 4 * f + k)) << (8 * k);
    return dgs::fp32_bits_to_double(b);
  }
  return dgs::fp16_to_double(uint16_t(read(base + 2 * f) | (read(base + 2 * f + 1) << 8)));
}

void check_projection(const std::string& name) {
  dgs::Scene scene = dgs::make_scene(name, 1);
  dgs::SceneMemory memory(scene);
  dgs::ReadFn read = memory.reader();
  dgs::JobParams job = dgs::parse_job(dgs::scene_registers(scene));
  std::vector<dgs::Splat> splats[2];
  dgs::project_job(job, read, splats, nullptr);
  double worst = 0;
  int compared = 0;
  for (uint32_t v = 0; v < job.views; ++v)
    for (uint32_t g = 0; g < job.gauss_count; ++g) {
      const dgs::Splat& s = splats[v][g];
      if (s.cull != 0) continue;
      double pos[3], scale[3], q[4];
      for (int k = 0; k < 3; ++k) {
        pos[k] = record_field(job, read, g, k);
        scale[k] = record_field(job, read, g, 3 + k);
      }
      for (int k = 0; k < 4; ++k) q[k] = record_field(job, read, g, 6 + k);
      Projected p = reference_projection(job, int(v), pos, scale, q);
      // a, r, e back to the inverse covariance
      double inv_xx = s.a, inv_xy = s.a * s.r, inv_yy = s.a * s.r * s.r + s.e;
      auto rel = [](double a, double b) {
        return std::fabs(a - b) / std::max(std::fabs(b), 1e-300);
      };
      double err = std::max({std::fabs(p.u - s.u) / 1024, std::fabs(p.v - s.v) / 1024,
                             rel(s.z, p.z), rel(inv_xx, p.conic[0]),
                             std::fabs(inv_xy - p.conic[1]) / std::sqrt(p.conic[0] * p.conic[2]),
                             rel(inv_yy, p.conic[2]), rel(s.extent, p.extent)});
      worst = std::max(worst, err);
      ++compared;
    }
  report(compared > 0 && worst < 1e-9, ("independent projection, " + name).c_str(),
         "%d splats, worst relative error %.3g", compared, worst);
}

// BRUTE-FORCE RENDER
// Splat-major over a box from the conic, with its own key order and blending code. The
// images must equal the tiled model bit for bit, because each pixel sees the same
// operations in the same order.
void check_brute_force(const std::string& name, uint32_t variant, uint32_t sort_entries = 4096) {
  dgs::Scene scene = dgs::make_scene(name, 1, variant);
  dgs::SceneMemory memory(scene);
  dgs::ReadFn read = memory.reader();
  dgs::RegMap regs = dgs::scene_registers(scene);
  dgs::ModelOptions options;
  options.sort_entries = sort_entries;
  dgs::ModelResult model = dgs::run_model(regs, read, options);
  dgs::JobParams job = dgs::parse_job(regs);
  std::vector<dgs::Splat> splats[2];
  dgs::project_job(job, read, splats, nullptr);

  uint32_t width = job.width, height = job.height, tiles_x = (width + 15) / 16;
  double k2 = job.k_sigma * job.k_sigma;
  double worst = 0;
  uint64_t keys = 0;
  bool lists_match = true;
  for (uint32_t v = 0; v < job.views; ++v) {
    std::vector<std::pair<uint64_t, uint32_t>> order;
    for (uint32_t g = 0; g < job.gauss_count; ++g) {
      if (splats[v][g].cull != 0) continue;
      uint32_t row[4], pos[3];
      for (int c = 0; c < 4; ++c) row[c] = job.view[v].matrix_bits[8 + c];
      for (int k = 0; k < 3; ++k) pos[k] = bits_of(float(record_field(job, read, g, k)));
      order.push_back({(uint64_t(reference_depth_bits(row, pos)) << 32) | g, g});
    }
    std::sort(order.begin(), order.end());

    size_t pixels = size_t(width) * height;
    std::vector<double> color(3 * pixels, 0.0), depth_sum(pixels, 0.0), trans(pixels, 1.0);
    std::vector<char> done(pixels, 0);
    std::vector<uint32_t> list(((height + 15) / 16) * tiles_x, 0);
    std::vector<uint32_t> stamp(list.size(), 0);
    for (size_t n = 0; n < order.size(); ++n) {
      const dgs::Splat& s = splats[v][order[n].second];
      double inv_det = 1.0 / (s.a * s.e);  // determinant of the inverse is a * e
      double half_x = std::sqrt(k2 * (s.a * s.r * s.r + s.e) * inv_det) + 1;
      double half_y = std::sqrt(k2 * s.a * inv_det) + 1;
      int x0 = std::max(0, int(std::floor(s.u - half_x))),
          x1 = std::min(int(width) - 1, int(std::ceil(s.u + half_x)));
      int y0 = std::max(0, int(std::floor(s.v - half_y))),
          y1 = std::min(int(height) - 1, int(std::ceil(s.v + half_y)));
      for (int y = y0; y <= y1; ++y)
        for (int x = x0; x <= x1; ++x) {
          size_t at = size_t(y) * width + x;
          double dx = x + 0.5 - s.u, dy = y + 0.5 - s.v;
          double t = dx + s.r * dy;
          double q = s.a * t * t + s.e * dy * dy;
          if (q > k2) continue;
          uint32_t tile = uint32_t(y / 16) * tiles_x + uint32_t(x / 16);
          if (stamp[tile] != n + 1) {
            stamp[tile] = uint32_t(n + 1);
            ++list[tile];
          }
          if (done[at]) continue;
          double alpha = std::min(job.alpha_cap, s.opacity * std::exp(-0.5 * q));
          if (alpha < job.alpha_min) continue;
          double next = trans[at] * (1.0 - alpha);
          if (next < job.t_term) {
            done[at] = 1;
            continue;
          }
          for (int c = 0; c < 3; ++c) color[3 * at + c] += s.color[c] * alpha * trans[at];
          depth_sum[at] += s.z * alpha * trans[at];
          trans[at] = next;
        }
    }
    for (size_t t = 0; t < list.size(); ++t) {
      keys += list[t];
      if (list[t] != model.list_len[v][t]) lists_match = false;
    }
    const dgs::ViewResult& out = model.view[v];
    for (size_t at = 0; at < pixels; ++at) {
      double t = trans[at];
      for (int c = 0; c < 3; ++c)
        worst = std::max(
            worst, std::fabs(out.color[4 * at + c] - (color[3 * at + c] + t * job.background[c])));
      worst = std::max(worst, std::fabs(out.color[4 * at + 3] - ((1 - t) + t * job.background[3])));
      worst = std::max(worst, std::fabs(out.trans[at] - t));
      worst = std::max(worst, std::fabs(out.depth[at] - (t < 1 ? depth_sum[at] / (1 - t) : 0.0)));
    }
  }
  char label[128];
  std::snprintf(label, sizeof label, "brute force equals tiled model, %s variant %u", name.c_str(),
                variant);
  report(worst == 0 && keys == model.keys_min && lists_match, label,
         "worst difference %.3g, keys %llu vs %llu, lists %s", worst, (unsigned long long)keys,
         (unsigned long long)model.keys_min, lists_match ? "equal" : "differ");
}

// MIRROR SYMMETRY
// Mirroring x in a one-view scene seen from the origin mirrors the image. The rotation
// becomes (w, x, -y, -z) and the SH coefficients that are odd in x change sign.
void check_mirror() {
  dgs::Scene scene = dgs::make_scene("one_view", 3);
  dgs::RegMap regs = dgs::scene_registers(scene);
  regs[DGS_V_MAT(0, 0, 3)] = 0;
  regs[DGS_V_CX(0)] = bits_of(float(scene.width) / 2);
  dgs::Scene mirrored = scene;
  auto& records = mirrored.mem_init[0].second;
  const int odd[] = {3, 4, 7, 10, 13, 15};
  for (size_t g = 0; g < records.size() / 128; ++g) {
    auto flip = [&](int field) { records[128 * g + 2 * field + 1] ^= 0x80; };
    flip(0);
    flip(8);
    flip(9);
    for (int k : odd)
      for (int c = 0; c < 3; ++c) flip(11 + 3 * k + c);
  }
  dgs::ModelResult a = dgs::run_model(regs, dgs::SceneMemory(scene).reader());
  dgs::ModelResult b = dgs::run_model(regs, dgs::SceneMemory(mirrored).reader());
  double worst = 0;
  uint32_t w = scene.width;
  for (uint32_t y = 0; y < scene.height; ++y)
    for (uint32_t x = 0; x < w; ++x) {
      size_t p = size_t(y) * w + x, m = size_t(y) * w + (w - 1 - x);
      for (int c = 0; c < 4; ++c)
        worst = std::max(worst, std::fabs(a.view[0].color[4 * p + c] - b.view[0].color[4 * m + c]));
      worst = std::max(worst, std::fabs(a.view[0].depth[p] - b.view[0].depth[m]));
    }
  report(worst < 1e-9 && a.keys_min > 100, "mirror symmetry", "worst difference %.3g", worst);
}

// RECORD FORMATS
// The same values as FP16 and FP32 records give the same job.
void check_record_formats() {
  dgs::Scene scene = dgs::make_scene("planes", 2);
  dgs::RegMap regs = dgs::scene_registers(scene);
  uint32_t cfg = (regs[DGS_JOB_CFG] & ~DGS_CFG_SH_MASK) | (1u << DGS_CFG_SH_SHIFT);
  regs[DGS_JOB_CFG] = cfg;
  dgs::ModelResult half = dgs::run_model(regs, dgs::SceneMemory(scene).reader());

  dgs::Scene wide = scene;
  auto& src = scene.mem_init[0].second;
  auto& dst = wide.mem_init[0].second;
  for (size_t g = 0; g < src.size() / 128; ++g) {
    std::fill(dst.begin() + 128 * g, dst.begin() + 128 * g + 128, 0xFF);  // reserved bytes as NaN
    for (int f = 0; f < 23; ++f) {
      uint16_t h = uint16_t(src[128 * g + 2 * f] | (src[128 * g + 2 * f + 1] << 8));
      float v = float(dgs::fp16_to_double(h));
      std::memcpy(&dst[128 * g + 4 * f], &v, 4);
    }
  }
  regs[DGS_JOB_CFG] = cfg | DGS_CFG_REC_FP32;
  dgs::ModelResult full = dgs::run_model(regs, dgs::SceneMemory(wide).reader());
  bool same = half.status == DGS_STATUS_OK && full.status == DGS_STATUS_OK &&
              half.keys_min == full.keys_min;
  for (int v = 0; v < 2; ++v)
    same = same && half.view[v].color == full.view[v].color &&
           half.view[v].depth == full.view[v].depth;
  report(same, "FP16 and FP32 records of equal values render alike");
}

// OUTPUT ENCODERS
void check_encoders() {
  int errors = 0;
  for (uint32_t h = 0; h < 0x10000; ++h) {
    uint32_t exp = (h >> 10) & 0x1F;
    if (exp == 0x1F) continue;
    uint16_t want = exp == 0 ? uint16_t(h & 0x8000) : uint16_t(h);
    if (dgs::encode_fp16(dgs::fp16_to_double(uint16_t(h))) != want) ++errors;
    if (dgs::fp16_from_double(dgs::fp16_to_double(uint16_t(h))) != h) ++errors;
  }
  struct Case {
    double in;
    uint16_t out;
  } cases[] = {{1.0 + 0x1.0p-11, 0x3C00},
               {1.0 + 3 * 0x1.0p-11, 0x3C02},
               {1.0 + 0x1.0p-11 + 0x1.0p-30, 0x3C01},
               {65504.0, 0x7BFF},
               {65519.99, 0x7BFF},
               {65520.0, 0x7C00},
               {-1e9, 0xFC00},
               {0x1.0p-14, 0x0400},
               {0x1.0p-14 * (1 - 0x1.0p-12), 0x0400},
               {0x1.0p-14 * (1 - 0x1.0p-10), 0x0000},
               {-0x1.0p-20, 0x8000},
               {-0.0, 0x8000}};
  for (const Case& c : cases)
    if (dgs::encode_fp16(c.in) != c.out) ++errors;
  struct Byte {
    double in;
    uint8_t out;
  } bytes[] = {{-0.5, 0},  {0.5 / 255 - 1e-12, 0},    {0.5 / 255, 1},
               {0.5, 128}, {254.5 / 255 - 1e-9, 254}, {1.0, 255},
               {7.0, 255}};
  for (const Byte& b : bytes)
    if (dgs::encode_rgba8(b.in) != b.out) ++errors;
  report(errors == 0, "RGBA8 and FP16 encoders", "%d errors", errors);
}

// JOB STATUS
void check_status() {
  int wrong = 0;
  for (uint32_t variant = 0; variant < 14; ++variant) {
    dgs::Scene s = dgs::make_scene("param_error", 1, variant);
    dgs::ModelResult r = dgs::run_model(dgs::scene_registers(s), dgs::SceneMemory(s).reader());
    if (r.status != DGS_STATUS_PARAM || r.tag != 0x200 + variant || r.projected != 0) {
      std::printf("  param_error variant %u gave status %u\n", variant, r.status);
      ++wrong;
    }
  }
  report(wrong == 0, "every param_error variant posts PARAM with its tag");

  auto status = [](const char* name, uint32_t variant, uint32_t entries, uint32_t sh_max = 3) {
    dgs::Scene s = dgs::make_scene(name, 1, variant);
    dgs::ModelOptions options;
    options.sort_entries = entries;
    options.sh_degree_max = sh_max;
    return dgs::run_model(dgs::scene_registers(s), dgs::SceneMemory(s).reader(), options).status;
  };
  report(status("keybuf_overflow", 0, 4096) == DGS_STATUS_KEYBUF, "keybuf_overflow posts KEYBUF");
  report(status("long_lists", 0, 4096) == DGS_STATUS_OK &&
             status("long_lists", 0, 1024) == DGS_STATUS_OK &&
             status("long_lists", 1, 2048) == DGS_STATUS_OK,
         "long_lists renders past the sort entries with room to spill");
  report(status("termination_merge", 0, 1024) == DGS_STATUS_OK &&
             status("termination_merge", 1, 4096) == DGS_STATUS_OK &&
             status("termination_merge", 1, 1024) == DGS_STATUS_OK,
         "termination_merge renders on every build");
  for (uint32_t variant = 0; variant < 2; ++variant) {
    dgs::Scene s = dgs::make_scene("termination_merge", 1, variant);
    dgs::ModelResult r = dgs::run_model(dgs::scene_registers(s), dgs::SceneMemory(s).reader());
    uint32_t longest = 0;
    for (uint32_t n : r.list_len[0]) longest = std::max(longest, n);
    report(r.terminated >= 1 && longest == r.list_len[0][0] &&
               r.pairs_model + longest / 2 < r.keys_min,
           variant ? "termination_merge variant 1 ends its longest tile early"
                   : "termination_merge variant 0 ends its longest tile early",
           "longest list %u, pairs %llu, keys %llu", longest, (unsigned long long)r.pairs_model,
           (unsigned long long)r.keys_min);
  }
  for (uint32_t entries : {1024u, 2048u, 4096u}) {
    bool ok = true;
    for (const char* name :
         {"long_lists", "termination_merge", "exact_lists", "spill_termination", "read_ahead"})
      ok = ok && status(name, 1, entries) == DGS_STATUS_OK;
    report(ok, "long-list scenes render on every build", "%u sort entries", entries);
  }
  bool dilation_bound = status("dilation", 0, 4096, 3) == DGS_STATUS_OK;
  for (uint32_t variant = 8; variant < 13; ++variant)
    dilation_bound = dilation_bound && status("dilation", variant, 4096, 3) == DGS_STATUS_PARAM;
  report(dilation_bound, "DILATION below 2^-10 or not finite posts PARAM, and 2^-10 renders");
  report(status("smoke", 0, 4096, 0) == DGS_STATUS_PARAM &&
             status("fp32_records", 1, 4096, 0) == DGS_STATUS_OK &&
             status("smoke", 1, 4096, 0) == DGS_STATUS_OK,
         "SH degree above the build's maximum posts PARAM");
}

// LONG LISTS
void check_spill_area() {
  struct Need {
    uint64_t keys;
    uint32_t entries;
    uint64_t bytes;
  };
  const Need needs[] = {{1024, 1024, 0},         {1025, 1024, 16384},     {2048, 1024, 16384},
                        {2049, 1024, 24576},     {16384, 1024, 131072},   {16385, 1024, 278528},
                        {4097, 4096, 65536},     {65536, 4096, 524288},   {65537, 4096, 1114112},
                        {524288, 1024, 8388608}, {524288, 4096, 8388608}, {0, 2048, 0}};
  int wrong = 0;
  for (const Need& n : needs)
    if (dgs::spill_bytes(n.keys, n.entries) != n.bytes) {
      std::printf("  %llu keys at S = %u: %llu bytes, expected %llu\n", (unsigned long long)n.keys,
                  n.entries, (unsigned long long)dgs::spill_bytes(n.keys, n.entries),
                  (unsigned long long)n.bytes);
      ++wrong;
    }
  report(wrong == 0 && dgs::spill_passes(16385, 1024) == 1 && dgs::spill_passes(16384, 1024) == 0 &&
             dgs::spill_passes(524288, 1024) == 2,
         "spill area and passes follow the formula of the specification");

  // Exact lists: both bounds give the designed length of every tile
  for (uint32_t variant : {0u, 4u, 2u}) {
    uint32_t s = 1024u << variant % 4;
    dgs::Scene scene = dgs::make_scene("exact_lists", 1, variant);
    dgs::RegMap regs = dgs::scene_registers(scene);
    dgs::ModelOptions options;
    options.sort_entries = s;
    dgs::ModelResult r = dgs::run_model(regs, dgs::SceneMemory(scene).reader(), options);
    const uint32_t designed[12] = {
        s + 1, 2 * s, s, 40, 37, s - 1, variant & 4 ? 16 * s + 1 : 3 * s + 5, 20, 60, s + 1, 25, 0};
    bool exact = r.list_len[0].size() == 12;
    for (uint32_t t = 0; exact && t < 12; ++t)
      exact = r.list_len[0][t] == designed[t] && r.list_bound[0][t] == designed[t];
    uint64_t need = dgs::spill_bytes(designed[6], s);
    report(
        exact && r.spill_need_min == need && r.spill_need_max == need && r.status == DGS_STATUS_OK,
        "exact_lists has lists of exactly S - 1 to 3S + 5 or 16S + 1 keys",
        "variant %u, S = %u, need %llu to %llu", variant, s, (unsigned long long)r.spill_need_min,
        (unsigned long long)r.spill_need_max);

    // SPILL_SIZE at the need, one burst short and one burst
    uint32_t sizes[3] = {uint32_t(need), uint32_t(need - 64), 64};
    uint32_t expect[3] = {DGS_STATUS_OK, DGS_STATUS_SPILL, DGS_STATUS_SPILL};
    bool statuses = true;
    for (int k = 0; k < 3; ++k) {
      regs[DGS_SPILL_SIZE] = sizes[k];
      dgs::ModelResult sized = dgs::run_model(regs, dgs::SceneMemory(scene).reader(), options);
      statuses = statuses && sized.status == expect[k] && !sized.spill_undecided &&
                 (expect[k] == DGS_STATUS_OK || sized.tiles == 0);
    }
    report(statuses, "SPILL exactly when SPILL_SIZE is below the need", "variant %u", variant);
  }

  // A tile of each scene's shape terminates early or streams whole
  dgs::ModelOptions small;
  small.sort_entries = 1024;
  for (uint32_t variant : {0u, 4u}) {
    dgs::Scene scene = dgs::make_scene("spill_termination", 1, variant);
    dgs::ModelResult r =
        dgs::run_model(dgs::scene_registers(scene), dgs::SceneMemory(scene).reader(), small);
    uint32_t hidden = r.list_len[0][5], taken = r.list_taken[0][5];
    bool others_whole = r.terminated == 1;
    for (uint32_t t : {1u, 4u, 6u, 8u, 10u}) others_whole = others_whole && r.list_len[0][t] > 1024;
    report(
        hidden > (variant ? 20480u : 3083u) && taken < 1024 && others_whole && !r.spill_undecided,
        "spill_termination ends tile (1, 1) inside its first run and streams the other long tiles "
        "whole",
        "variant %u: tile (1, 1) %u keys, %u taken", variant, hidden, taken);
  }
  dgs::Scene ahead = dgs::make_scene("read_ahead", 1, 0);
  dgs::ModelResult r =
      dgs::run_model(dgs::scene_registers(ahead), dgs::SceneMemory(ahead).reader(), small);
  const uint32_t shape[6] = {1250, 100, 1250, 100, 1250, 100};
  bool exact = r.list_len[0].size() == 6;
  for (uint32_t t = 0; exact && t < 6; ++t)
    exact = r.list_len[0][t] == shape[t] && r.list_bound[0][t] == shape[t] &&
            r.list_taken[0][t] == shape[t];
  report(exact, "read_ahead has lists of 1,250 and 100 keys at S = 1,024, streamed whole");
}

// SCENES
struct Region {
  uint64_t base, size;
  const char* what;
};

void check_scenes() {
  int problems = 0, near_page_end = 0;
  for (const std::string& name : dgs::scene_names()) {
    if (name == "param_error") continue;
    for (uint32_t variant = 0; variant < (name == "one_tile_all" ? 1u : 3u); ++variant) {
      dgs::Scene s = dgs::make_scene(name, 7, variant);
      dgs::Scene again = dgs::make_scene(name, 7, variant);
      if (s.reg_writes != again.reg_writes || s.mem_init != again.mem_init) {
        std::printf("  %s variant %u is not repeatable\n", name.c_str(), variant);
        ++problems;
      }
      for (const auto& w : s.reg_writes) {
        uint32_t o = w.first;
        bool staging = (o >= DGS_JOB_TAG && o <= DGS_PLANE(3, 3)) ||
                       (o >= DGS_VIEW(0) && o <= DGS_V_TRANS_STRIDE(0)) ||
                       (o >= DGS_VIEW(1) && o <= DGS_V_TRANS_STRIDE(1));
        if (!staging || o % 4) {
          std::printf("  %s writes offset 0x%x\n", name.c_str(), o);
          ++problems;
        }
      }
      dgs::JobParams job = dgs::parse_job(dgs::scene_registers(s));
      if (!dgs::job_is_valid(job, 3)) {
        std::printf("  %s variant %u fails validation\n", name.c_str(), variant);
        ++problems;
      }
      uint32_t color_bytes = job.out_fp16 ? 8 : 4;
      std::vector<Region> regions = {{job.scene_base, 128ull * job.gauss_count, "records"},
                                     {job.keybuf_base, job.keybuf_size, "key buffer"},
                                     {job.spill_base, job.spill_size, "spill"}};
      for (uint32_t v = 0; v < job.views; ++v) {
        const dgs::ViewParams& p = job.view[v];
        regions.push_back({p.rec2d_base, 32ull * job.gauss_count, "2D records"});
        uint64_t rows = job.height - 1;
        if (job.color_en)
          regions.push_back(
              {p.color_base, p.color_stride * rows + color_bytes * job.width, "color"});
        if (job.depth_en)
          regions.push_back({p.depth_base, p.depth_stride * rows + 4ull * job.width, "depth"});
        if (job.trans_en)
          regions.push_back({p.trans_base, p.trans_stride * rows + 4ull * job.width, "trans"});
      }
      for (size_t i = 0; i < regions.size(); ++i) {
        const Region& r = regions[i];
        if (r.base + r.size > s.mem_bytes) ++problems;
        if ((r.base + r.size) / 4096 != r.base / 4096 && 4096 - r.base % 4096 <= 2048)
          ++near_page_end;
        for (size_t j = i + 1; j < regions.size(); ++j)
          if (r.base < regions[j].base + regions[j].size && regions[j].base < r.base + r.size) {
            std::printf("  %s: %s overlaps %s\n", name.c_str(), r.what, regions[j].what);
            ++problems;
          }
      }
    }
  }
  report(problems == 0 && near_page_end > 20,
         "scenes are repeatable, valid and laid out without overlap",
         "%d problems, %d buffers start within 2 KB of a page end", problems, near_page_end);

  dgs::Scene first = dgs::make_scene("back_to_back", 1, 0);
  bool same_layout = true, pose_differs = false;
  for (uint32_t variant = 1; variant < 4; ++variant) {
    dgs::Scene other = dgs::make_scene("back_to_back", 1, variant);
    same_layout = same_layout && other.mem_init == first.mem_init &&
                  other.reg_writes.size() == first.reg_writes.size();
    for (size_t i = 0; i < other.reg_writes.size() && same_layout; ++i) {
      uint32_t offset = other.reg_writes[i].first;
      bool pose = offset >= DGS_VIEW(0) && (offset & 0x7F) < 0x30;
      if (offset != first.reg_writes[i].first)
        same_layout = false;
      else if (pose)
        pose_differs |= other.reg_writes[i].second != first.reg_writes[i].second;
      else if (offset != DGS_JOB_TAG && other.reg_writes[i].second != first.reg_writes[i].second)
        same_layout = false;
    }
  }
  report(same_layout && pose_differs, "back_to_back variants change only the pose and tag");

  for (uint32_t variant = 0; variant < 2; ++variant) {
    dgs::Scene nf = dgs::make_scene("nonfinite", 1, variant);
    dgs::ModelResult r = dgs::run_model(dgs::scene_registers(nf), dgs::SceneMemory(nf).reader());
    report(r.nonfinite == 27 && r.culled_by[1] == 54 && r.culled == r.culled_by[1],
           variant ? "nonfinite case culls only used fields, FP32 records"
                   : "nonfinite case culls only used fields, FP16 records",
           "nonfinite records %llu, culled NONFINITE %llu", (unsigned long long)r.nonfinite,
           (unsigned long long)r.culled_by[1]);
  }

  dgs::Scene tp = dgs::make_scene("throughput", 1);
  dgs::JobParams job = dgs::parse_job(dgs::scene_registers(tp));
  bool spec = job.width == 256 && job.height == 256 && job.views == 2 && job.gauss_count == 20000 &&
              !job.rec_fp32 && job.sh_degree == 3 && !job.out_fp16 && job.view[0].fx == 256 &&
              job.view[0].cx == 128 &&
              std::fabs(job.view[1].matrix[3] - job.view[0].matrix[3] + 0.064) < 1e-6;
  for (uint32_t offset : {DGS_DILATION, DGS_K_SIGMA, DGS_ALPHA_CAP, DGS_ALPHA_MIN, DGS_T_TERM,
                          DGS_NEAR, DGS_GUARD})
    spec = spec && dgs::scene_registers(tp)[offset] == dgs::reg_reset_value(offset);
  // run-ahead cap (TILING bits 24:16) of 320, the rest of TILING at reset
  const uint32_t run_ahead_mask = 0x1ffu << 16;
  spec = spec && dgs::scene_registers(tp)[DGS_TILING] ==
                     ((dgs::reg_reset_value(DGS_TILING) & ~run_ahead_mask) | (320u << 16));
  report(spec, "throughput case has the measured scene's job fields");
}

}  // namespace

int main() {
  check_depth_key();
  check_single_gaussian();
  check_equal_key_order();
  check_sh_orthonormal();
  check_keybuf_fit();
  check_sh_direction();
  for (const char* name : {"smoke", "needles", "near_straddle", "fp32_records"})
    check_projection(name);
  for (const std::string& name : dgs::scene_names()) {
    if (name == "param_error" || name == "one_tile_all") continue;
    check_brute_force(name, 0);
  }
  check_brute_force("long_lists", 1);
  check_brute_force("needles", 2);
  check_brute_force("termination_merge", 1);
  check_mirror();
  check_record_formats();
  check_encoders();
  check_status();
  check_spill_area();
  check_scenes();
  std::printf("model selftest: %d checks, %d failed\n", checks, failures);
  return failures ? 1 : 0;
}

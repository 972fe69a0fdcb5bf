#include "dgs_model.h"

#include <algorithm>
#include <cfloat>
#include <cmath>
#include <cstring>
#include <limits>

#include "dgs_regs.h"

namespace dgs {

// READINGS OF OPEN POINTS
// Each choice below settles a point that the specification leaves open. They sit together
// so that a later ruling changes one place.
namespace reading {
// Binary32 register values and FP32 record fields that are subnormal are read as zero,
// as every binary32 operator of the design reads them.
constexpr bool kFlushSubnormalInputs = true;
// A rotation of zero squared length counts in the NONFINITE counter like a non-finite field.
constexpr bool kZeroRotationCountsNonfinite = true;
// GAUSS_COUNT is validated on the whole 32-bit register value.
constexpr uint32_t kGaussCountMask = 0xFFFFFFFFu;
// OFFSCREEN needs the square to lie strictly outside [0, W] x [0, H], so touching is a hit.
constexpr bool kOffscreenStrict = true;
// keys_min, list lengths and KEYBUF count only pixel centers inside the viewport, which gives
// a lower bound on what the binner emits.
constexpr bool kMinimumCoverageInViewport = true;
// The binner's list of a tile holds at most the splats whose square of half-side radius + 1
// around the mean meets the tile. The extra pixel covers a binary32 mean and radius.
constexpr double kListBoundSlack = 1.0;
}  // namespace reading

namespace {

constexpr uint32_t kTileDim = 16;
constexpr uint32_t kTilePixels = 256;
constexpr uint32_t kMaxViewDim = 1440;
constexpr uint32_t kMaxGaussians = 524288;
constexpr uint32_t kRadiusMax = 2047;
constexpr uint32_t kAddrHiMask = 0xFFu;  // address bits 39:32

enum Cull : uint32_t {
  kCullNone = 0,
  kCullNonFinite = 1,
  kCullPlane = 2,
  kCullNear = 3,
  kCullGuard = 4,
  kCullDet = 5,
  kCullAlpha = 6,
  kCullOffscreen = 7
};

// SH CONSTANTS
constexpr double kC0 = 0.28209479177387814;
constexpr double kC1 = 0.4886025119029199;
constexpr double kC2[5] = {1.0925484305920792, -1.0925484305920792, 0.31539156525252005,
                           -1.0925484305920792, 0.5462742152960396};
constexpr double kC3[7] = {-0.5900435899266435, 2.890611442640554,   -0.4570457994644658,
                           0.3731763325901154,  -0.4570457994644658, 1.445305721320277,
                           -0.5900435899266435};

uint32_t reg(const RegMap& regs, uint32_t offset) {
  auto it = regs.find(offset);
  return it == regs.end() ? reg_reset_value(offset) : it->second;
}

double reg_float(const RegMap& regs, uint32_t offset) {
  return fp32_bits_to_double(reg(regs, offset));
}

uint64_t reg_addr(const RegMap& regs, uint32_t lo) {
  return uint64_t(reg(regs, lo)) | (uint64_t(reg(regs, lo + 4) & kAddrHiMask) << 32);
}

float bits_to_float(uint32_t bits) {
  float f;
  std::memcpy(&f, &bits, 4);
  return f;
}

uint32_t float_to_bits(float f) {
  uint32_t bits;
  std::memcpy(&bits, &f, 4);
  return bits;
}

// Binary32 result with flush below 2^-126 and one quiet NaN
float fp32_result(float x) {
  if (std::isnan(x)) return bits_to_float(0x7FC00000u);
  if (x != 0.0f && std::fabs(x) < FLT_MIN) return std::copysign(0.0f, x);
  return x;
}

float fp32_operand(uint32_t bits) {
  if ((bits & 0x7F800000u) == 0) bits &= 0x80000000u;
  return bits_to_float(bits);
}

bool fp16_finite(uint16_t h) { return (h & 0x7C00u) != 0x7C00u; }
bool fp32_finite(uint32_t b) { return (b & 0x7F800000u) != 0x7F800000u; }

uint32_t round_up(uint32_t value, uint32_t step) { return (value + step - 1) / step * step; }

struct Gaussian {
  double pos[3];
  uint32_t pos_bits[3];  // binary32 patterns seen by projection
  double scale[3];
  double rot[4];
  double opacity;
  double sh[48];
  bool nonfinite;
  bool zero_rotation;
};

Gaussian read_gaussian(const JobParams& job, const ReadFn& read, uint32_t index) {
  Gaussian g{};
  uint64_t base = job.scene_base + 128ull * index;
  uint32_t coeffs = 3 * (job.sh_degree + 1) * (job.sh_degree + 1);
  uint32_t fields = 11 + coeffs;
  bool nonfinite = false;
  double value[11 + 48];
  uint32_t bits32[11 + 48];
  for (uint32_t f = 0; f < fields; ++f) {
    if (job.rec_fp32) {
      uint32_t b = 0;
      for (int k = 0; k < 4; ++k) b |= uint32_t(read(base + 4 * f + k)) << (8 * k);
      nonfinite |= !fp32_finite(b);
      value[f] = fp32_bits_to_double(b);
      bits32[f] = float_to_bits(float(value[f]));
    } else {
      uint16_t h = uint16_t(read(base + 2 * f) | (read(base + 2 * f + 1) << 8));
      nonfinite |= !fp16_finite(h);
      value[f] = fp16_to_double(h);
      bits32[f] = float_to_bits(float(value[f]));
    }
  }
  for (int k = 0; k < 3; ++k) {
    g.pos[k] = value[k];
    g.pos_bits[k] = bits32[k];
    g.scale[k] = value[3 + k];
  }
  for (int k = 0; k < 4; ++k) g.rot[k] = value[6 + k];
  g.opacity = value[10];
  for (uint32_t k = 0; k < coeffs; ++k) g.sh[k] = value[11 + k];
  g.nonfinite = nonfinite;
  double length2 = 0;
  for (int k = 0; k < 4; ++k) length2 += g.rot[k] * g.rot[k];
  g.zero_rotation = !nonfinite && length2 == 0.0;
  return g;
}

using Mat3 = std::array<std::array<double, 3>, 3>;

Mat3 world_covariance(const Gaussian& g) {
  double n = std::sqrt(g.rot[0] * g.rot[0] + g.rot[1] * g.rot[1] + g.rot[2] * g.rot[2] +
                       g.rot[3] * g.rot[3]);
  double w = g.rot[0] / n, x = g.rot[1] / n, y = g.rot[2] / n, z = g.rot[3] / n;
  Mat3 rot = {{{1 - 2 * (y * y + z * z), 2 * (x * y - w * z), 2 * (x * z + w * y)},
               {2 * (x * y + w * z), 1 - 2 * (x * x + z * z), 2 * (y * z - w * x)},
               {2 * (x * z - w * y), 2 * (y * z + w * x), 1 - 2 * (x * x + y * y)}}};
  Mat3 m{};
  for (int i = 0; i < 3; ++i)
    for (int j = 0; j < 3; ++j) m[i][j] = rot[i][j] * g.scale[j];
  Mat3 sigma{};
  for (int i = 0; i < 3; ++i)
    for (int j = 0; j < 3; ++j) {
      double acc = 0;
      for (int k = 0; k < 3; ++k) acc += m[i][k] * m[j][k];
      sigma[i][j] = acc;
    }
  return sigma;
}

void sh_color(const JobParams& job, const ViewParams& view, const Gaussian& g, double out[3]) {
  const double* mat = view.matrix;
  double t[3] = {mat[3], mat[7], mat[11]};
  double center[3];
  for (int j = 0; j < 3; ++j) center[j] = -(mat[j] * t[0] + mat[4 + j] * t[1] + mat[8 + j] * t[2]);
  double d[3];
  for (int j = 0; j < 3; ++j) d[j] = g.pos[j] - center[j];
  double n = std::sqrt(d[0] * d[0] + d[1] * d[1] + d[2] * d[2]);
  double x = d[0] / n, y = d[1] / n, z = d[2] / n;

  double dir[3] = {x, y, z};
  double basis[16];
  sh_basis(dir, basis);

  uint32_t count = (job.sh_degree + 1) * (job.sh_degree + 1);
  for (int ch = 0; ch < 3; ++ch) {
    double s = 0;
    for (uint32_t k = 0; k < count; ++k) s += basis[k] * g.sh[3 * k + ch];
    out[ch] = std::min(std::max(s + 0.5, 0.0), 1.0);
  }
}

Splat project_one(const JobParams& job, const ViewParams& view, const Gaussian& g,
                  const Mat3& sigma, uint32_t index) {
  Splat s{};
  s.index = index;
  const double* mat = view.matrix;

  uint32_t row2[4];
  for (int c = 0; c < 4; ++c) row2[c] = view.matrix_bits[8 + c];
  s.depth_bits = fp32_depth_bits(row2, g.pos_bits);

  if (g.nonfinite || g.zero_rotation) {
    s.cull = kCullNonFinite;
    return s;
  }

  // CULL PLANES
  for (int p = 0; p < 4; ++p) {
    if (!((job.plane_en >> p) & 1)) continue;
    const double* pl = job.planes[p];
    if (pl[0] * g.pos[0] + pl[1] * g.pos[1] + pl[2] * g.pos[2] + pl[3] < 0) {
      s.cull = kCullPlane;
      return s;
    }
  }

  // VIEW SPACE
  double vp[3];
  for (int r = 0; r < 3; ++r)
    vp[r] = mat[4 * r] * g.pos[0] + mat[4 * r + 1] * g.pos[1] + mat[4 * r + 2] * g.pos[2] +
            mat[4 * r + 3];
  double x = vp[0], y = vp[1], z = vp[2];
  s.z = z;
  if (z < job.near_plane) {
    s.cull = kCullNear;
    return s;
  }

  // MEAN AND GUARD BAND
  s.u = view.fx * x / z + view.cx;
  s.v = view.fy * y / z + view.cy;
  double w = job.width, h = job.height, guard = job.guard_band;
  if (s.u < -guard || s.u > w + guard || s.v < -guard || s.v > h + guard) {
    s.cull = kCullGuard;
    return s;
  }

  // 2D COVARIANCE
  Mat3 wmat{};
  for (int r = 0; r < 3; ++r)
    for (int c = 0; c < 3; ++c) wmat[r][c] = mat[4 * r + c];
  Mat3 tmp{}, sv{};
  for (int i = 0; i < 3; ++i)
    for (int j = 0; j < 3; ++j) {
      double acc = 0;
      for (int k = 0; k < 3; ++k) acc += wmat[i][k] * sigma[k][j];
      tmp[i][j] = acc;
    }
  for (int i = 0; i < 3; ++i)
    for (int j = 0; j < 3; ++j) {
      double acc = 0;
      for (int k = 0; k < 3; ++k) acc += tmp[i][k] * wmat[j][k];
      sv[i][j] = acc;
    }
  double jac[2][3] = {{view.fx / z, 0, -view.fx * x / (z * z)},
                      {0, view.fy / z, -view.fy * y / (z * z)}};
  double js[2][3];
  for (int i = 0; i < 2; ++i)
    for (int j = 0; j < 3; ++j) {
      double acc = 0;
      for (int k = 0; k < 3; ++k) acc += jac[i][k] * sv[k][j];
      js[i][j] = acc;
    }
  double s2[2][2];
  for (int i = 0; i < 2; ++i)
    for (int j = 0; j < 2; ++j) {
      double acc = 0;
      for (int k = 0; k < 3; ++k) acc += js[i][k] * jac[j][k];
      s2[i][j] = acc;
    }
  double sxx = s2[0][0] + job.dilation;
  double syy = s2[1][1] + job.dilation;
  double sxy = 0.5 * (s2[0][1] + s2[1][0]);

  // DETERMINANT GUARD AND CONIC
  double det = sxx * syy - sxy * sxy;
  if (!(det > 0) || !std::isfinite(det)) {
    s.cull = kCullDet;
    return s;
  }
  s.a = syy / det;
  s.r = -sxy / syy;
  s.e = 1.0 / syy;

  // RADIUS
  double m = 0.5 * (sxx + syy);
  double lambda = m + std::sqrt(std::max(0.1, m * m - det));
  s.extent = job.k_sigma * std::sqrt(lambda);
  double radius = std::ceil(s.extent);
  s.radius = (radius >= kRadiusMax || !(radius == radius)) ? kRadiusMax : uint32_t(radius);

  s.opacity = g.opacity;
  if (g.opacity < job.alpha_min) {
    s.cull = kCullAlpha;
    return s;
  }

  double rad = s.radius;
  bool miss;
  if (reading::kOffscreenStrict)
    miss = s.u + rad < 0 || s.u - rad > w || s.v + rad < 0 || s.v - rad > h;
  else
    miss = s.u + rad <= 0 || s.u - rad >= w || s.v + rad <= 0 || s.v - rad >= h;
  if (miss) {
    s.cull = kCullOffscreen;
    return s;
  }

  sh_color(job, view, g, s.color);
  s.cull = kCullNone;
  return s;
}

// TILE COVERAGE
// Marks every tile holding a pixel center with q <= k^2. The analytic row interval is only
// a start, and its ends are moved until the q test that blending uses agrees with them.
struct Coverage {
  uint32_t tiles_x, tiles_y;
  std::vector<std::vector<uint32_t>> lists;  // sorted splat positions per tile, whole tiles
  std::vector<uint32_t> in_view;             // per tile, pixel centers inside the viewport only
  std::vector<uint32_t> bound;               // per tile, splats whose square meets the tile
};

// Bounding square of the radius, clamped to the viewport's tiles
void bound_splat(const Splat& s, Coverage& cov) {
  double reach = double(s.radius) + reading::kListBoundSlack;
  double last_x = double(cov.tiles_x) - 1, last_y = double(cov.tiles_y) - 1;
  double x0 = std::floor((s.u - reach) / kTileDim), x1 = std::floor((s.u + reach) / kTileDim);
  double y0 = std::floor((s.v - reach) / kTileDim), y1 = std::floor((s.v + reach) / kTileDim);
  if (x1 < 0 || y1 < 0 || x0 > last_x || y0 > last_y) return;
  for (double ty = std::max(0.0, y0); ty <= std::min(last_y, y1); ++ty)
    for (double tx = std::max(0.0, x0); tx <= std::min(last_x, x1); ++tx)
      ++cov.bound[uint32_t(ty) * cov.tiles_x + uint32_t(tx)];
}

void cover_splat(const JobParams& job, const Splat& s, uint32_t position, double k2, Coverage& cov,
                 std::vector<uint32_t>& mark_all, std::vector<uint32_t>& mark_view) {
  int span_x = int(cov.tiles_x * kTileDim), span_y = int(cov.tiles_y * kTileDim);
  int width = int(job.width), height = int(job.height);
  double reach = s.extent + 2.0;
  double row_lo = std::floor(s.v - reach), row_hi = std::ceil(s.v + reach);
  int j0 = int(std::max(0.0, row_lo));
  int j1 = int(std::min(double(span_y - 1), row_hi));
  uint32_t stamp = position + 1;

  auto inside = [&](int i, int j) { return splat_quadratic(s, i + 0.5, j + 0.5) <= k2; };

  for (int j = j0; j <= j1; ++j) {
    double dy = j + 0.5 - s.v;
    double rest = k2 - s.e * dy * dy;
    if (rest < 0) continue;
    double half = std::sqrt(rest / s.a);
    double center = s.u - s.r * dy;
    double lo_f = std::ceil(center - half - 0.5), hi_f = std::floor(center + half - 0.5);
    int lo = int(std::max(0.0, std::min(double(span_x), lo_f)));
    int hi = int(std::max(-1.0, std::min(double(span_x - 1), hi_f)));
    if (lo > hi) {
      int probe = int(std::max(0.0, std::min(double(span_x - 1), std::floor(center))));
      if (!inside(probe, j)) continue;
      lo = hi = probe;
    }
    while (lo > 0 && inside(lo - 1, j)) --lo;
    while (hi < span_x - 1 && inside(hi + 1, j)) ++hi;
    while (lo <= hi && !inside(lo, j)) ++lo;
    while (hi >= lo && !inside(hi, j)) --hi;
    if (lo > hi) continue;

    uint32_t ty = uint32_t(j) / kTileDim;
    for (int tx = lo / int(kTileDim); tx <= hi / int(kTileDim); ++tx) {
      uint32_t t = ty * cov.tiles_x + uint32_t(tx);
      if (mark_all[t] != stamp) {
        mark_all[t] = stamp;
        cov.lists[t].push_back(position);
      }
    }

    bool row_in_view = j < height;
    int vlo = std::max(lo, 0), vhi = std::min(hi, width - 1);
    if (!reading::kMinimumCoverageInViewport) {
      row_in_view = true;
      vlo = lo;
      vhi = hi;
    }
    if (row_in_view && vlo <= vhi) {
      for (int tx = vlo / int(kTileDim); tx <= vhi / int(kTileDim); ++tx) {
        uint32_t t = ty * cov.tiles_x + uint32_t(tx);
        if (mark_view[t] != stamp) {
          mark_view[t] = stamp;
          cov.in_view[t] += 1;
        }
      }
    }
  }
}

// PIXEL BLENDING
struct Pixel {
  double color[3];
  double depth_sum;
  double trans;
  bool done;
  double depth_far;
};

// Returns true when this splat finished the pixel.
bool blend_pixel(const JobParams& job, const Splat& s, double k2, double px, double py, Pixel& p) {
  if (p.done) return false;
  double q = splat_quadratic(s, px, py);
  if (q > k2) return false;
  double alpha = std::min(job.alpha_cap, s.opacity * std::exp(-0.5 * q));
  if (alpha < job.alpha_min) return false;
  double next = p.trans * (1.0 - alpha);
  if (next < job.t_term) {
    p.done = true;
    return true;
  }
  for (int c = 0; c < 3; ++c) p.color[c] += s.color[c] * alpha * p.trans;
  p.depth_sum += s.z * alpha * p.trans;
  p.depth_far = std::max(p.depth_far, s.z);
  p.trans = next;
  return false;
}

void composite(const JobParams& job, const Pixel& p, uint32_t x, uint32_t y, ViewResult& out) {
  size_t at = size_t(y) * job.width + x;
  for (int c = 0; c < 3; ++c) out.color[4 * at + c] = p.color[c] + p.trans * job.background[c];
  out.color[4 * at + 3] = (1.0 - p.trans) + p.trans * job.background[3];
  out.depth[at] = p.trans < 1.0 ? p.depth_sum / (1.0 - p.trans) : 0.0;
  out.trans[at] = p.trans;
  out.depth_far[at] = p.depth_far;
}

}  // namespace

// NUMERIC HELPERS
double fp16_to_double(uint16_t h) {
  int sign = (h >> 15) & 1;
  int exp = (h >> 10) & 0x1F;
  int frac = h & 0x3FF;
  double v;
  if (exp == 0)
    v = std::ldexp(double(frac), -24);
  else if (exp == 31)
    v = frac ? std::numeric_limits<double>::quiet_NaN() : std::numeric_limits<double>::infinity();
  else
    v = std::ldexp(double(frac | 0x400), exp - 25);
  return sign ? -v : v;
}

double fp32_bits_to_double(uint32_t bits) {
  if (reading::kFlushSubnormalInputs && (bits & 0x7F800000u) == 0) bits &= 0x80000000u;
  return double(bits_to_float(bits));
}

// Contraction stays off here even if the file is built without -ffp-contract=off, because
// a fused multiply-add changes the key.
#if defined(__GNUC__) && !defined(__clang__)
#define DGS_UNFUSED __attribute__((optimize("fp-contract=off")))
#else
#define DGS_UNFUSED
#endif

DGS_UNFUSED uint32_t fp32_depth_bits(const uint32_t row[4], const uint32_t pos[3]) {
#if defined(__clang__)
#pragma STDC FP_CONTRACT OFF
#endif
  float m0 = fp32_operand(row[0]), m1 = fp32_operand(row[1]);
  float m2 = fp32_operand(row[2]), m3 = fp32_operand(row[3]);
  float px = fp32_operand(pos[0]), py = fp32_operand(pos[1]), pz = fp32_operand(pos[2]);
  float p0 = fp32_result(m0 * px);
  float p1 = fp32_result(m1 * py);
  float s01 = fp32_result(p0 + p1);
  float p2 = fp32_result(m2 * pz);
  float s012 = fp32_result(s01 + p2);
  float z = fp32_result(s012 + m3);
  return float_to_bits(z);
}

bool depth_key_is_unfused() {
  float a = 1.0f + 0x1.0p-12f, b = -(1.0f + 0x1.0p-11f);
  uint32_t row[4] = {float_to_bits(a), float_to_bits(b), 0, 0};
  uint32_t pos[3] = {float_to_bits(1.0f + 0x1.0p-12f + 0x1.0p-23f), float_to_bits(1.0f), 0};
  return fp32_depth_bits(row, pos) == float_to_bits(0x1.0p-22f);
}

uint32_t reg_reset_value(uint32_t offset) {
  switch (offset) {
    case DGS_ID:
      return DGS_ID_VALUE;
    case DGS_JOB_CFG:
      return 0x00000132u;
    case DGS_DILATION:
      return 0x3E99999Au;
    case DGS_K_SIGMA:
      return 0x40400000u;
    case DGS_ALPHA_CAP:
      return 0x3F7D70A4u;
    case DGS_ALPHA_MIN:
      return 0x3B808081u;
    case DGS_T_TERM:
      return 0x38D1B717u;
    case DGS_NEAR:
      return 0x3E4CCCCDu;
    case DGS_GUARD:
      return 0x43800000u;
    case DGS_TILING:
      return 0x00C00400u;
    case DGS_MEM_RD_WEIGHT:
      return 0x00014244u;
    case DGS_MEM_WR_WEIGHT:
      return 0x00041241u;
    default:
      return 0;
  }
}

void sh_basis(const double d[3], double basis[16]) {
  double x = d[0], y = d[1], z = d[2];
  double xx = x * x, yy = y * y, zz = z * z;
  basis[0] = kC0;
  basis[1] = -kC1 * y;
  basis[2] = kC1 * z;
  basis[3] = -kC1 * x;
  basis[4] = kC2[0] * x * y;
  basis[5] = kC2[1] * y * z;
  basis[6] = kC2[2] * (2 * zz - xx - yy);
  basis[7] = kC2[3] * x * z;
  basis[8] = kC2[4] * (xx - yy);
  basis[9] = kC3[0] * y * (3 * xx - yy);
  basis[10] = kC3[1] * x * y * z;
  basis[11] = kC3[2] * y * (4 * zz - xx - yy);
  basis[12] = kC3[3] * z * (2 * zz - 3 * xx - 3 * yy);
  basis[13] = kC3[4] * x * (4 * zz - xx - yy);
  basis[14] = kC3[5] * z * (xx - yy);
  basis[15] = kC3[6] * x * (xx - 3 * yy);
}

uint64_t splat_key(const Splat& s) { return (uint64_t(s.depth_bits) << 32) | s.index; }

double splat_quadratic(const Splat& s, double px, double py) {
  double dx = px - s.u;
  double dy = py - s.v;
  double t = dx + s.r * dy;
  return s.a * t * t + s.e * dy * dy;
}

uint8_t encode_rgba8(double v) {
  if (std::isnan(v)) v = 0;
  double c = std::min(std::max(v, 0.0), 1.0);
  return uint8_t(std::floor(c * 255.0 + 0.5));
}

uint16_t encode_fp16(double v) {
  uint16_t sign = std::signbit(v) ? 0x8000u : 0;
  if (std::isnan(v)) return 0x7E00u;
  double a = std::fabs(v);
  if (std::isinf(a)) return sign | 0x7C00u;
  if (a == 0) return sign;
  int exp;
  std::frexp(a, &exp);  // a = f * 2^exp, f in [0.5, 1)
  // 11 significant bits, nearest even, unbounded exponent
  double scaled = std::ldexp(a, 11 - exp);
  double rounded = std::nearbyint(scaled);
  double result = std::ldexp(rounded, exp - 11);
  if (result < std::ldexp(1.0, -14)) return sign;
  if (result >= 65536.0) return sign | 0x7C00u;
  int e;
  std::frexp(result, &e);
  uint32_t biased = uint32_t(e - 1 + 15);
  uint32_t frac = uint32_t(std::ldexp(result, 11 - e)) & 0x3FFu;
  return uint16_t(sign | (biased << 10) | frac);
}

// JOB FIELDS
JobParams parse_job(const RegMap& regs) {
  JobParams job{};
  job.tag = reg(regs, DGS_JOB_TAG) & 0xFFFFu;
  uint32_t cfg = reg(regs, DGS_JOB_CFG);
  job.views = (cfg & DGS_CFG_VIEWS_MASK) >> DGS_CFG_VIEWS_SHIFT;
  job.rec_fp32 = cfg & DGS_CFG_REC_FP32;
  job.out_fp16 = cfg & DGS_CFG_OUT_FP16;
  job.sh_degree = (cfg & DGS_CFG_SH_MASK) >> DGS_CFG_SH_SHIFT;
  job.color_en = cfg & DGS_CFG_COLOR_EN;
  job.depth_en = cfg & DGS_CFG_DEPTH_EN;
  job.trans_en = cfg & DGS_CFG_TRANS_EN;
  job.plane_en = (cfg & DGS_CFG_PLANE_EN_MASK) >> DGS_CFG_PLANE_EN_SHIFT;
  job.scene_base = reg_addr(regs, DGS_SCENE_BASE_LO);
  job.gauss_count = reg(regs, DGS_GAUSS_COUNT) & reading::kGaussCountMask;
  uint32_t viewport = reg(regs, DGS_VIEWPORT);
  job.width = viewport & DGS_VIEWPORT_W_MASK;
  job.height = (viewport & DGS_VIEWPORT_H_MASK) >> DGS_VIEWPORT_H_SHIFT;
  for (int c = 0; c < 4; ++c) job.background[c] = reg_float(regs, DGS_BG(c));
  job.dilation = reg_float(regs, DGS_DILATION);
  job.k_sigma = reg_float(regs, DGS_K_SIGMA);
  job.alpha_cap = reg_float(regs, DGS_ALPHA_CAP);
  job.alpha_min = reg_float(regs, DGS_ALPHA_MIN);
  job.t_term = reg_float(regs, DGS_T_TERM);
  job.near_plane = reg_float(regs, DGS_NEAR);
  job.guard_band = reg_float(regs, DGS_GUARD);
  for (int p = 0; p < 4; ++p)
    for (int i = 0; i < 4; ++i) job.planes[p][i] = reg_float(regs, DGS_PLANE(p, i));
  uint32_t tiling = reg(regs, DGS_TILING);
  job.band_cap = tiling & DGS_TILING_BAND_CAP_MASK;
  job.strip_height = (tiling & DGS_TILING_STRIP_MASK) >> DGS_TILING_STRIP_SHIFT;
  job.run_ahead = (tiling & DGS_TILING_RUNAHEAD_MASK) >> DGS_TILING_RUNAHEAD_SHIFT;
  job.keybuf_base = reg_addr(regs, DGS_KEYBUF_BASE_LO);
  job.keybuf_size = reg(regs, DGS_KEYBUF_SIZE);
  job.spill_base = reg_addr(regs, DGS_SPILL_BASE_LO);
  job.spill_size = reg(regs, DGS_SPILL_SIZE);
  for (uint32_t v = 0; v < 2; ++v) {
    ViewParams& view = job.view[v];
    for (uint32_t r = 0; r < 3; ++r)
      for (uint32_t c = 0; c < 4; ++c) {
        uint32_t bits = reg(regs, DGS_V_MAT(v, r, c));
        view.matrix_bits[4 * r + c] = bits;
        view.matrix[4 * r + c] = fp32_bits_to_double(bits);
      }
    view.fx = reg_float(regs, DGS_V_FX(v));
    view.fy = reg_float(regs, DGS_V_FY(v));
    view.cx = reg_float(regs, DGS_V_CX(v));
    view.cy = reg_float(regs, DGS_V_CY(v));
    view.rec2d_base = reg_addr(regs, DGS_V_REC2D_LO(v));
    view.color_base = reg_addr(regs, DGS_V_COLOR_LO(v));
    view.color_stride = reg(regs, DGS_V_COLOR_STRIDE(v));
    view.depth_base = reg_addr(regs, DGS_V_DEPTH_LO(v));
    view.depth_stride = reg(regs, DGS_V_DEPTH_STRIDE(v));
    view.trans_base = reg_addr(regs, DGS_V_TRANS_LO(v));
    view.trans_stride = reg(regs, DGS_V_TRANS_STRIDE(v));
  }
  return job;
}

bool job_is_valid(const JobParams& job, uint32_t sh_degree_max) {
  if (job.views != 1 && job.views != 2) return false;
  if (job.sh_degree > sh_degree_max) return false;
  if (job.rec_fp32 && job.sh_degree > 1) return false;
  if (job.width == 0 || job.width > kMaxViewDim) return false;
  if (job.height == 0 || job.height > kMaxViewDim) return false;
  if (job.gauss_count == 0 || job.gauss_count > kMaxGaussians) return false;
  if (job.scene_base % 64) return false;
  if (job.keybuf_base % 256 || job.keybuf_size == 0 || job.keybuf_size % 512) return false;
  if (job.spill_base % 64 || job.spill_size == 0 || job.spill_size % 64) return false;
  if (job.strip_height == 0) return false;
  if (!std::isfinite(job.dilation) || job.dilation < 0x1.0p-10) return false;
  uint32_t tiles_x = (job.width + kTileDim - 1) / kTileDim;
  for (uint32_t v = 0; v < job.views; ++v) {
    const ViewParams& view = job.view[v];
    if (view.rec2d_base % 1024) return false;
    struct Plane {
      bool enabled;
      uint64_t base;
      uint32_t stride;
      uint32_t align;
    };
    uint32_t color_align = job.out_fp16 ? 128 : 64;
    Plane planes[3] = {{job.color_en, view.color_base, view.color_stride, color_align},
                       {job.depth_en, view.depth_base, view.depth_stride, 64},
                       {job.trans_en, view.trans_base, view.trans_stride, 64}};
    for (const Plane& p : planes) {
      if (!p.enabled) continue;
      if (p.base % p.align || p.stride % p.align) return false;
      if (uint64_t(p.stride) < uint64_t(tiles_x) * p.align) return false;
    }
  }
  return true;
}

void project_job(const JobParams& job, const ReadFn& read, std::vector<Splat> splats[2],
                 uint64_t* nonfinite_records) {
  uint64_t nonfinite = 0;
  for (uint32_t v = 0; v < job.views; ++v) splats[v].assign(job.gauss_count, Splat{});
  for (uint32_t g = 0; g < job.gauss_count; ++g) {
    Gaussian gauss = read_gaussian(job, read, g);
    if (gauss.nonfinite || (gauss.zero_rotation && reading::kZeroRotationCountsNonfinite))
      ++nonfinite;
    Mat3 sigma{};
    if (!gauss.nonfinite && !gauss.zero_rotation) sigma = world_covariance(gauss);
    for (uint32_t v = 0; v < job.views; ++v)
      splats[v][g] = project_one(job, job.view[v], gauss, sigma, g);
  }
  if (nonfinite_records) *nonfinite_records = nonfinite;
}

// JOB
ModelResult run_model(const RegMap& regs, const ReadFn& read) {
  return run_model(regs, read, ModelOptions{});
}

ModelResult run_model(const RegMap& regs, const ReadFn& read, const ModelOptions& options) {
  ModelResult result{};
  JobParams job = parse_job(regs);
  result.tag = job.tag;
  if (!job_is_valid(job, options.sh_degree_max)) {
    result.status = DGS_STATUS_PARAM;
    return result;
  }

  std::vector<Splat> splats[2];
  project_job(job, read, splats, &result.nonfinite);
  result.projected = uint64_t(job.views) * job.gauss_count;

  uint32_t tiles_x = (job.width + kTileDim - 1) / kTileDim;
  uint32_t tiles_y = (job.height + kTileDim - 1) / kTileDim;
  double k2 = job.k_sigma * job.k_sigma;
  uint32_t half_bytes = job.keybuf_size / 2;
  uint32_t table_row_bytes = 8 * tiles_x;
  bool keybuf_error = false;
  uint64_t bands = 0;

  for (uint32_t v = 0; v < job.views; ++v) {
    for (const Splat& s : splats[v]) {
      if (s.cull != kCullNone) {
        ++result.culled;
        ++result.culled_by[s.cull];
      }
    }

    // KEY ORDER
    std::vector<uint32_t> order;
    for (uint32_t g = 0; g < job.gauss_count; ++g)
      if (splats[v][g].cull == kCullNone) order.push_back(g);
    std::sort(order.begin(), order.end(), [&](uint32_t l, uint32_t r) {
      return splat_key(splats[v][l]) < splat_key(splats[v][r]);
    });

    // COVERAGE
    Coverage cov;
    cov.tiles_x = tiles_x;
    cov.tiles_y = tiles_y;
    cov.lists.assign(tiles_x * tiles_y, {});
    cov.in_view.assign(tiles_x * tiles_y, 0);
    cov.bound.assign(tiles_x * tiles_y, 0);
    std::vector<uint32_t> mark_all(tiles_x * tiles_y, 0), mark_view(tiles_x * tiles_y, 0);
    for (uint32_t pos = 0; pos < order.size(); ++pos) {
      cover_splat(job, splats[v][order[pos]], pos, k2, cov, mark_all, mark_view);
      bound_splat(splats[v][order[pos]], cov);
    }

    result.list_len[v] = cov.in_view;
    result.list_bound[v] = cov.bound;
    for (uint32_t t = 0; t < tiles_x * tiles_y; ++t) {
      uint32_t low = cov.in_view[t];
      uint32_t high = std::max<uint32_t>(cov.bound[t], uint32_t(cov.lists[t].size()));
      result.keys_min += low;
      result.keys_tile += cov.lists[t].size();
      result.max_list = std::max<uint64_t>(result.max_list, low);
      result.max_list_bound = std::max<uint64_t>(result.max_list_bound, high);
      result.spill_need_min =
          std::max(result.spill_need_min, spill_bytes(low, options.sort_entries));
      result.spill_need_max =
          std::max(result.spill_need_max, spill_bytes(high, options.sort_entries));
      if (high > options.sort_entries) {
        ++result.long_tiles;
        result.spill_keys += uint64_t(high) * (spill_passes(high, options.sort_entries) + 2);
      }
    }

    // BAND PLANNING
    uint32_t band_rows = 0;
    uint64_t band_lists = 0;
    for (uint32_t ty = 0; ty < tiles_y; ++ty) {
      uint64_t row_lists = 0;
      for (uint32_t tx = 0; tx < tiles_x; ++tx)
        row_lists += round_up(8 * cov.in_view[ty * tiles_x + tx], 64);
      uint64_t row_alone = round_up(table_row_bytes, 64) + row_lists;
      result.max_row_bytes = std::max(result.max_row_bytes, row_alone);
      if (row_alone > half_bytes) keybuf_error = true;
      uint64_t grown = round_up(table_row_bytes * (band_rows + 1), 64) + band_lists + row_lists;
      bool capped = job.band_cap != 0 && band_rows == job.band_cap;
      if (band_rows == 0) {
        band_rows = 1;
        band_lists = row_lists;
      } else if (grown > half_bytes || capped) {
        ++bands;
        band_rows = 1;
        band_lists = row_lists;
      } else {
        ++band_rows;
        band_lists += row_lists;
      }
    }
    if (band_rows) ++bands;

    // TILED BLENDING
    ViewResult& out = result.view[v];
    out.color.assign(size_t(job.width) * job.height * 4, 0.0);
    out.depth.assign(size_t(job.width) * job.height, 0.0);
    out.trans.assign(size_t(job.width) * job.height, 1.0);
    out.depth_far.assign(size_t(job.width) * job.height, 0.0);
    std::vector<Pixel> tile(kTilePixels);
    for (uint32_t ty = 0; ty < tiles_y; ++ty) {
      for (uint32_t tx = 0; tx < tiles_x; ++tx) {
        for (Pixel& p : tile) p = Pixel{{0, 0, 0}, 0, 1.0, false, 0};
        uint32_t done = 0;
        uint64_t taken = 0;
        for (uint32_t pos : cov.lists[ty * tiles_x + tx]) {
          const Splat& s = splats[v][order[pos]];
          ++taken;
          for (uint32_t i = 0; i < kTilePixels; ++i) {
            double px = kTileDim * tx + (i % kTileDim) + 0.5;
            double py = kTileDim * ty + (i / kTileDim) + 0.5;
            if (blend_pixel(job, s, k2, px, py, tile[i])) ++done;
          }
          if (done == kTilePixels) break;
        }
        if (done == kTilePixels) ++result.terminated;
        result.pairs_model += taken;
        result.list_taken[v].push_back(uint32_t(taken));
        for (uint32_t i = 0; i < kTilePixels; ++i) {
          uint32_t x = kTileDim * tx + i % kTileDim, y = kTileDim * ty + i / kTileDim;
          if (x < job.width && y < job.height) composite(job, tile[i], x, y, out);
        }
      }
    }
  }

  result.bands = bands;
  result.tiles = uint64_t(job.views) * tiles_x * tiles_y;
  // KEYBUF is found after pass one, before the sorter reaches a long tile
  result.spill_undecided = false;
  if (keybuf_error) {
    result.status = DGS_STATUS_KEYBUF;
    result.tiles = 0;
  } else if (job.spill_size < result.spill_need_min) {
    result.status = DGS_STATUS_SPILL;
    result.tiles = 0;
  } else {
    result.status = DGS_STATUS_OK;
    result.spill_undecided = job.spill_size < result.spill_need_max;
  }
  return result;
}

// LONG LISTS
uint32_t spill_runs(uint64_t keys, uint32_t sort_entries) {
  return uint32_t((keys + sort_entries - 1) / sort_entries);
}

uint32_t spill_passes(uint64_t keys, uint32_t sort_entries) {
  uint32_t passes = 0;
  for (uint64_t runs = spill_runs(keys, sort_entries); runs > 16; runs = (runs + 15) / 16) ++passes;
  return passes;
}

uint64_t spill_bytes(uint64_t keys, uint32_t sort_entries) {
  if (keys <= sort_entries) return 0;
  uint64_t area = 8ull * sort_entries * spill_runs(keys, sort_entries);
  return spill_runs(keys, sort_entries) <= 16 ? area : 2 * area;
}

}  // namespace dgs

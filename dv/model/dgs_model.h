#ifndef DGS_MODEL_H
#define DGS_MODEL_H

#include <array>
#include <cstdint>
#include <functional>
#include <map>
#include <string>
#include <utility>
#include <vector>

namespace dgs {

using RegMap =
    std::map<uint32_t, uint32_t>;  // register offset -> value as written, absent = reset value
using ReadFn = std::function<uint8_t(uint64_t addr)>;  // byte of the memory image before the job

struct Scene {
  std::string name;
  uint32_t seed;
  std::vector<std::pair<uint32_t, uint32_t>> reg_writes;  // staging writes in order, no CMD
  std::vector<std::pair<uint64_t, std::vector<uint8_t>>> mem_init;  // regions to preload
  uint64_t mem_bytes;                                               // address range the job touches
  uint32_t width, height, views;
};
std::vector<std::string> scene_names();
// variant selects another pose, or the small change listed with each case
Scene make_scene(const std::string& name, uint32_t seed, uint32_t variant = 0);

struct ViewResult {
  std::vector<double> color;  // (y*width + x)*4 + c, composited R, G, B, A
  std::vector<double> depth;  // y*width + x
  std::vector<double> trans;  // y*width + x
  std::vector<double> depth_far;  // y*width + x, largest view depth among the blended splats
};

// Views are rendered whenever the job passes validation, also for KEYBUF and SPILL, and
// are empty for PARAM and for an unused view.
struct ModelResult {
  uint32_t status;
  uint32_t tag;
  ViewResult view[2];
  uint64_t projected;    // Gaussian-views projected
  uint64_t culled;       // culled Gaussian-views
  uint64_t nonfinite;    // records with a non-finite used field or a zero rotation
  uint64_t tiles;        // tiles written, zero unless the status is OK
  uint64_t keys_min;     // keys of the float64 coverage inside the viewport, a lower bound
  uint64_t pairs_model;  // splat-tile pairs up to termination, an estimate of PAIRS

  // EXTRA STATISTICS
  uint64_t culled_by[8] = {};  // per cull reason, index as dgs_pkg::cull_e
  uint64_t keys_tile = 0;      // keys when edge tiles count pixel centers outside the viewport
  uint64_t max_list = 0;       // longest tile list of the float64 coverage
  uint64_t max_row_bytes = 0;  // largest key-buffer footprint of a single tile row
  uint64_t bands = 0;          // bands planned from the float64 counts
  uint64_t terminated = 0;     // tiles that terminated in the model
  std::vector<uint32_t> list_len[2];  // per view, ty*TX + tx, float64 coverage
  std::vector<uint32_t> list_bound[2];  // per view, ty*TX + tx, most keys the binner can emit
  std::vector<uint32_t> list_taken[2];  // per view, ty*TX + tx, splats taken up to termination

  // LONG LISTS, from the lower and upper bounds of each tile's list
  uint64_t max_list_bound = 0;  // longest list the binner can emit
  uint64_t spill_need_min = 0;  // spill bytes that the job needs at least
  uint64_t spill_need_max = 0;  // spill bytes that the job needs at most
  uint64_t long_tiles = 0;      // tiles whose list can exceed the sort entries
  uint64_t spill_keys = 0;      // keys moved through memory runs, an estimate
  // SPILL_SIZE lies between the two needs, so the status depends on the binner's margin
  bool spill_undecided = false;
};

ModelResult run_model(const RegMap& regs, const ReadFn& read);

// BUILD OPTIONS
struct ModelOptions {
  uint32_t sort_entries = 4096;
  uint32_t sh_degree_max = 3;
};
ModelResult run_model(const RegMap& regs, const ReadFn& read, const ModelOptions& options);

// Spill area of one tile list: 8S x ceil(L/S) bytes, doubled past 16 runs; 0 when L <= S
uint32_t spill_runs(uint64_t keys, uint32_t sort_entries);
uint32_t spill_passes(uint64_t keys, uint32_t sort_entries);
uint64_t spill_bytes(uint64_t keys, uint32_t sort_entries);

uint8_t encode_rgba8(double v);
uint16_t encode_fp16(double v);

// JOB FIELDS AND PROJECTED SPLATS
struct ViewParams {
  uint32_t matrix_bits[12];
  double matrix[12];  // row-major 3x4
  double fx, fy, cx, cy;
  uint64_t rec2d_base;
  uint64_t color_base, depth_base, trans_base;
  uint32_t color_stride, depth_stride, trans_stride;
};

struct JobParams {
  uint32_t tag;
  uint32_t views;
  bool rec_fp32, out_fp16;
  uint32_t sh_degree;
  bool color_en, depth_en, trans_en;
  uint32_t plane_en;
  uint32_t width, height;
  uint64_t scene_base;
  uint32_t gauss_count;
  double background[4];
  double dilation, k_sigma, alpha_cap, alpha_min, t_term, near_plane, guard_band;
  double planes[4][4];
  uint32_t band_cap, strip_height, run_ahead;
  uint64_t keybuf_base, spill_base;
  uint32_t keybuf_size, spill_size;
  ViewParams view[2];
};

struct Splat {
  uint32_t index;
  uint32_t cull;        // 0 for a valid splat, else dgs_pkg::cull_e
  uint32_t depth_bits;  // binary32 view depth of the key
  double u, v, z;
  double a, r, e;  // factored conic
  double opacity;
  double color[3];
  uint32_t radius;
  double extent;  // k*sqrt(lambda) before the ceiling
};

JobParams parse_job(const RegMap& regs);
bool job_is_valid(const JobParams& job, uint32_t sh_degree_max);
// splats[v][g] for every Gaussian g of every used view
void project_job(const JobParams& job, const ReadFn& read, std::vector<Splat> splats[2],
                 uint64_t* nonfinite_records);
uint64_t splat_key(const Splat& s);
double splat_quadratic(const Splat& s, double px, double py);
void sh_basis(const double direction[3], double basis[16]);  // unit direction

// NUMERIC HELPERS
double fp16_to_double(uint16_t h);
double fp32_bits_to_double(uint32_t bits);  // subnormal read as zero
uint32_t fp32_depth_bits(const uint32_t row[4], const uint32_t pos[3]);
bool depth_key_is_unfused();  // false when the build fused the key's multiply and add
uint32_t reg_reset_value(uint32_t offset);

}  // namespace dgs

#endif

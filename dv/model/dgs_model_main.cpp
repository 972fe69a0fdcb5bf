#include <algorithm>
#include <chrono>
#include <cstdio>
#include <cstdlib>
#include <string>
#include <tuple>
#include <vector>

#include "dgs_model.h"
#include "dgs_regs.h"
#include "dgs_scene.h"

namespace {

const char* status_name(uint32_t status) {
  static const char* names[] = {"OK", "PARAM", "MEM", "KEYBUF", "SPILL", "INTERNAL", "ABORTED"};
  return status < 7 ? names[status] : "?";
}

void write_ppm(const std::string& path, const dgs::ViewResult& view, uint32_t width,
               uint32_t height) {
  FILE* f = std::fopen(path.c_str(), "wb");
  if (!f) {
    std::perror(path.c_str());
    std::exit(1);
  }
  std::fprintf(f, "P6\n%u %u\n255\n", width, height);
  for (size_t p = 0; p < size_t(width) * height; ++p)
    for (int c = 0; c < 3; ++c) std::fputc(dgs::encode_rgba8(view.color[4 * p + c]), f);
  std::fclose(f);
}

void usage() {
  std::fprintf(stderr,
               "usage: dgs_model_main [--seed N] [--variant N] [--sort N] [--sh-max N] "
               "[--ppm PREFIX] [--list] CASE|all ...\n");
  std::exit(2);
}

}  // namespace

int main(int argc, char** argv) {
  uint32_t seed = 1, variant = 0;
  dgs::ModelOptions options;
  std::string ppm;
  std::vector<std::string> cases;
  for (int i = 1; i < argc; ++i) {
    std::string arg = argv[i];
    auto value = [&]() -> uint32_t {
      if (i + 1 >= argc) usage();
      return uint32_t(std::strtoul(argv[++i], nullptr, 0));
    };
    if (arg == "--seed")
      seed = value();
    else if (arg == "--variant")
      variant = value();
    else if (arg == "--sort")
      options.sort_entries = value();
    else if (arg == "--sh-max")
      options.sh_degree_max = value();
    else if (arg == "--ppm") {
      if (i + 1 >= argc) usage();
      ppm = argv[++i];
    } else if (arg == "--list") {
      for (const std::string& n : dgs::scene_names()) std::printf("%s\n", n.c_str());
      return 0;
    } else if (arg == "all") {
      for (const std::string& n : dgs::scene_names()) cases.push_back(n);
    } else if (!arg.empty() && arg[0] == '-') {
      usage();
    } else {
      cases.push_back(arg);
    }
  }
  if (cases.empty()) usage();

  for (const std::string& name : cases) {
    auto start = std::chrono::steady_clock::now();
    dgs::Scene scene = dgs::make_scene(name, seed, variant);
    dgs::SceneMemory memory(scene);
    dgs::ModelResult r = dgs::run_model(dgs::scene_registers(scene), memory.reader(), options);
    double seconds =
        std::chrono::duration<double>(std::chrono::steady_clock::now() - start).count();

    uint32_t tiles_x = (scene.width + 15) / 16;
    std::printf("%s seed %u variant %u: %ux%u, %u view(s), status %s, tag 0x%04x\n", name.c_str(),
                seed, variant, scene.width, scene.height, scene.views, status_name(r.status),
                r.tag);
    std::printf(
        "  G %llu  culled %llu (nonfinite %llu plane %llu near %llu guard %llu det %llu "
        "alpha %llu offscreen %llu)  nonfinite records %llu\n",
        (unsigned long long)r.projected, (unsigned long long)r.culled,
        (unsigned long long)r.culled_by[1], (unsigned long long)r.culled_by[2],
        (unsigned long long)r.culled_by[3], (unsigned long long)r.culled_by[4],
        (unsigned long long)r.culled_by[5], (unsigned long long)r.culled_by[6],
        (unsigned long long)r.culled_by[7], (unsigned long long)r.nonfinite);
    std::printf(
        "  keys_min %llu  keys_tile %llu  pairs_model %llu  tiles %llu  terminated %llu  "
        "bands %llu\n",
        (unsigned long long)r.keys_min, (unsigned long long)r.keys_tile,
        (unsigned long long)r.pairs_model, (unsigned long long)r.tiles,
        (unsigned long long)r.terminated, (unsigned long long)r.bands);
    std::printf("  longest list %llu  largest row %llu bytes  memory %llu bytes  model %.2f s\n",
                (unsigned long long)r.max_list, (unsigned long long)r.max_row_bytes,
                (unsigned long long)scene.mem_bytes, seconds);
    std::printf("  list bound %llu  long tiles %llu  spill need %llu to %llu bytes%s\n",
                (unsigned long long)r.max_list_bound, (unsigned long long)r.long_tiles,
                (unsigned long long)r.spill_need_min, (unsigned long long)r.spill_need_max,
                r.spill_undecided ? "  (status undecided)" : "");

    std::vector<std::tuple<uint32_t, uint32_t, uint32_t>> longest;  // length, view, tile
    for (uint32_t v = 0; v < 2; ++v)
      for (uint32_t t = 0; t < r.list_len[v].size(); ++t)
        longest.emplace_back(r.list_len[v][t], v, t);
    std::sort(longest.rbegin(), longest.rend());
    std::printf("  longest lists:");
    for (size_t k = 0; k < std::min<size_t>(5, longest.size()); ++k) {
      uint32_t t = std::get<2>(longest[k]);
      std::printf(" view %u (%u,%u) %u;", std::get<1>(longest[k]), t % tiles_x, t / tiles_x,
                  std::get<0>(longest[k]));
    }
    std::printf("\n");

    if (!ppm.empty())
      for (uint32_t v = 0; v < scene.views; ++v)
        if (!r.view[v].color.empty())
          write_ppm(ppm + name + "_v" + std::to_string(v) + ".ppm", r.view[v], scene.width,
                    scene.height);
  }
  return 0;
}

#include <algorithm>
#include <cstdio>
#include <cstdlib>
#include <map>
#include <random>
#include <vector>

#include "axi_mem.h"

using namespace dgs_tb;

namespace {

int failures = 0;

void expect(bool condition, const char* what) {
  if (!condition) {
    std::printf("FAIL %s\n", what);
    ++failures;
  }
}

uint8_t pattern(uint64_t addr) { return uint8_t((addr * 131u) ^ (addr >> 9)); }

struct PendingRead {
  uint64_t addr;
  uint32_t beats;
  bool narrow;
  uint32_t seq;
  uint32_t received = 0;
};

// Random manager against the model: reads of preloaded data, then writes and read-back
void traffic(const AxiMemConfig& config, const char* name) {
  AxiMem mem;
  mem.set_echo(true);
  mem.configure(config);
  std::vector<uint8_t> image(1 << 16);
  for (size_t k = 0; k < image.size(); ++k) image[k] = pattern(k);
  mem.write_bytes(0x100000, image.data(), image.size());

  std::mt19937 rng(config.seed + 7);
  std::map<uint32_t, std::vector<PendingRead>> by_id;
  std::vector<uint32_t> free_ids;
  for (uint32_t id = 0; id < 128; ++id) free_ids.push_back(id);
  uint32_t issued = 0;
  uint32_t completed = 0;
  uint32_t data_errors = 0;
  uint32_t order_errors = 0;
  bool r_held_changed = false;
  uint32_t newest_done = 0;
  uint32_t reordered = 0;

  AxiIn in;
  AxiOut out;
  in.reset = true;
  mem.step(in, out);
  in.reset = false;
  for (int cycle = 0; cycle < 200000 && completed < 2000; ++cycle) {
    // inputs of this cycle
    if (!in.ar_valid && issued < 2000 && !free_ids.empty() && rng() % 3 == 0) {
      const size_t slot = rng() % free_ids.size();
      const uint32_t id = free_ids[slot];
      free_ids.erase(free_ids.begin() + long(slot));
      const bool narrow = rng() % 4 == 0;
      const uint32_t beats = narrow ? 1 : 1u << (rng() % 5);
      const uint64_t size = narrow ? 32 : 64ull * beats;
      const uint64_t addr = 0x100000 + (uint64_t(rng()) % (image.size() / size)) * size;
      in.ar_valid = true;
      in.ar_id = id;
      in.ar_addr = addr;
      in.ar_len = beats - 1;
      in.ar_size = narrow ? 5 : 6;
      in.ar_burst = 1;
      by_id[id].push_back(PendingRead{addr, beats, narrow, issued});
      ++issued;
    }
    in.r_ready = rng() % 4 != 0;

    // handshakes of this cycle
    if (out.r_valid && in.r_ready) {
      auto& list = by_id[out.r_id];
      if (list.empty()) {
        ++order_errors;
      } else {
        PendingRead& read = list.front();
        const uint64_t beat_addr = read.narrow ? read.addr : read.addr + 64ull * read.received;
        const uint64_t line = beat_addr & ~63ull;
        const unsigned first = unsigned(beat_addr - line);
        const unsigned bytes = read.narrow ? 32 : 64;
        for (unsigned k = first; k < first + bytes; ++k) {
          const uint8_t got = uint8_t(out.r_data[k / 4] >> (8 * (k % 4)));
          if (got != pattern(line + k - 0x100000)) ++data_errors;
        }
        ++read.received;
        const bool last = read.received == read.beats;
        if (out.r_last != last) ++order_errors;
        if (last) {
          if (read.seq < newest_done) ++reordered;
          newest_done = std::max(newest_done, read.seq);
          list.erase(list.begin());
          ++completed;
          free_ids.push_back(out.r_id);
        }
      }
    }
    const bool ar_fire = in.ar_valid && out.ar_ready;
    const AxiOut previous = out;
    mem.step(in, out);
    if (previous.r_valid && !in.r_ready &&
        (!out.r_valid || out.r_id != previous.r_id || out.r_data != previous.r_data ||
         out.r_last != previous.r_last)) {
      r_held_changed = true;
    }
    if (ar_fire) in.ar_valid = false;
  }
  std::printf("%s: %u reads, %u data errors, %u order errors, %llu protocol errors\n", name,
              completed, data_errors, order_errors, (unsigned long long)mem.error_count());
  expect(completed == 2000, "all reads returned");
  expect(data_errors == 0, "read data");
  expect(order_errors == 0, "per-ID order and RLAST");
  expect(mem.error_count() == 0, "no protocol error on legal traffic");
  expect(!r_held_changed, "R held until RREADY");
  expect(config.reorder == (reordered > 0), "responses reordered only when asked");
}

// One write burst with AW and W in the given order, then B
void write_burst(AxiMem& mem, uint64_t addr, uint32_t beats, bool w_first, uint32_t* b_resp) {
  AxiIn in;
  AxiOut out;
  mem.step(in, out);
  std::vector<uint32_t> data(16);
  uint32_t sent = 0;
  bool aw_done = false;
  in.b_ready = true;
  for (int cycle = 0; cycle < 1000; ++cycle) {
    in.aw_valid = !aw_done && (!w_first || sent == beats);
    in.aw_id = 3;
    in.aw_addr = addr;
    in.aw_len = beats - 1;
    in.aw_size = 6;
    in.aw_burst = 1;
    in.w_valid = sent < beats;
    for (unsigned k = 0; k < 16; ++k) data[k] = 0x01010101u * (sent + 1) + k;
    in.w_data = data.data();
    in.w_strb = ~0ull;
    in.w_last = sent + 1 == beats;
    const bool aw_fire = in.aw_valid && out.aw_ready;
    const bool w_fire = in.w_valid && out.w_ready;
    const bool b_fire = out.b_valid && in.b_ready;
    if (b_fire) *b_resp = out.b_resp;
    mem.step(in, out);
    if (b_fire) return;
    aw_done |= aw_fire;
    if (w_fire) ++sent;
  }
  expect(false, "write response arrived");
}

void directed() {
  AxiMemConfig config;
  config.read_latency_min = config.read_latency_max = 5;
  config.write_latency_min = config.write_latency_max = 5;
  config.aw_stall = 0.5;
  config.w_stall = 0.5;

  // write data and counts, both AW/W orders
  AxiMem mem;
  mem.set_echo(false);
  mem.configure(config);
  uint32_t resp = 9;
  write_burst(mem, 0x2000, 4, false, &resp);
  expect(resp == kRespOkay, "write OKAY");
  expect(mem.read_byte(0x2000) == 0x01 && mem.read_byte(0x2040) == 0x02, "write data");
  expect(mem.write_count(0x20FF) == 1 && mem.write_count(0x2100) == 0, "write counts");
  write_burst(mem, 0x3000, 2, true, &resp);
  expect(mem.read_byte(0x3040) == 0x02, "W before AW");
  expect(mem.error_count() == 0, "no error on legal writes");

  // rule checks
  AxiMem bad;
  bad.set_echo(false);
  bad.configure(config);
  write_burst(bad, 0x2040, 2, false, &resp);
  expect(bad.error_count() >= 1, "misaligned burst flagged");
  AxiMem crossing;
  crossing.set_echo(false);
  crossing.configure(config);
  write_burst(crossing, 0x2FC0, 3, false, &resp);
  expect(crossing.error_count() >= 2, "3-beat burst and 4 KB crossing flagged");

  // injected write error
  AxiMem inject;
  inject.set_echo(false);
  inject.configure(config);
  inject.injection().enabled = true;
  inject.injection().on_write = true;
  inject.injection().lo = 0x4000;
  inject.injection().hi = 0x4100;
  inject.injection().resp = kRespDecerr;
  write_burst(inject, 0x4080, 2, false, &resp);
  expect(resp == kRespDecerr, "injected DECERR on write");
  expect(inject.write_count(0x4080) == 0, "failed write leaves memory");
  expect(inject.injection().first_addr == 0x4080 && inject.injection().first_write,
         "first error captured");
  expect(inject.injection().taken == 1, "error response counted once");

  // duplicate read ID and narrow write are flagged
  AxiMem dup;
  dup.set_echo(false);
  dup.configure(config);
  AxiIn in;
  AxiOut out;
  dup.step(in, out);
  in.ar_valid = true;
  in.ar_id = 5;
  in.ar_addr = 0x1000;
  in.ar_len = 0;
  in.ar_size = 6;
  in.ar_burst = 1;
  int accepted = 0;
  for (int cycle = 0; cycle < 4 && accepted < 2; ++cycle) {
    if (out.ar_ready) ++accepted;
    dup.step(in, out);
  }
  expect(dup.error_count() == 1, "duplicate read ID in flight flagged");

  // read of bytes with a write in flight
  AxiMem hazard;
  hazard.set_echo(false);
  config.write_latency_min = config.write_latency_max = 50;
  config.aw_stall = config.w_stall = 0.0;
  hazard.configure(config);
  AxiIn h;
  AxiOut ho;
  std::vector<uint32_t> data(16, 0);
  hazard.step(h, ho);
  h.aw_valid = h.w_valid = true;
  h.aw_addr = 0x5000;
  h.aw_size = 6;
  h.aw_burst = 1;
  h.w_data = data.data();
  h.w_last = true;
  hazard.step(h, ho);
  h.aw_valid = h.w_valid = false;
  h.ar_valid = true;
  h.ar_addr = 0x5000;
  h.ar_size = 6;
  h.ar_burst = 1;
  hazard.step(h, ho);
  hazard.step(h, ho);
  expect(hazard.error_count() >= 1, "read after write without response flagged");
}

}  // namespace

int main() {
  directed();
  AxiMemConfig plain;
  plain.read_latency_min = plain.read_latency_max = 150;
  traffic(plain, "fixed latency");
  AxiMemConfig random;
  random.seed = 11;
  random.read_latency_min = 10;
  random.read_latency_max = 400;
  random.ar_stall = 0.3;
  random.r_gap = 0.3;
  random.reorder = true;
  traffic(random, "random latency, reorder");
  random.interleave = true;
  random.seed = 12;
  traffic(random, "random latency, interleave");
  std::printf("%s: %d failures\n", failures ? "FAIL" : "PASS", failures);
  return failures ? 1 : 0;
}

#ifndef DGS_AXI_MEM_H
#define DGS_AXI_MEM_H

#include <array>
#include <cstdint>
#include <deque>
#include <memory>
#include <random>
#include <string>
#include <unordered_map>
#include <vector>

namespace dgs_tb {

constexpr unsigned kBeatBytes = 64;
constexpr unsigned kNarrowBytes = 32;
constexpr unsigned kPageBytes = 4096;
constexpr unsigned kRespOkay = 0;
constexpr unsigned kRespSlverr = 2;
constexpr unsigned kRespDecerr = 3;

struct AxiMemConfig {
  uint32_t seed = 1;
  uint32_t read_latency_min = 150;
  uint32_t read_latency_max = 150;
  uint32_t write_latency_min = 20;
  uint32_t write_latency_max = 20;
  double aw_stall = 0.0;  // chance that AWREADY is low in a cycle
  double w_stall = 0.0;
  double ar_stall = 0.0;
  double r_gap = 0.0;  // chance that no R beat is offered although one could be
  double b_gap = 0.0;
  bool reorder = false;     // responses out of order across IDs
  bool interleave = false;  // R beats of different IDs interleaved
  uint32_t stall_run = 1;   // a ready stall, once begun, lasts 1 to stall_run cycles
};

// Error response on an address range, optionally armed by a first write to a trigger range
struct ErrorInjection {
  bool enabled = false;
  uint64_t lo = 0;
  uint64_t hi = 0;
  bool on_read = false;
  bool on_write = false;
  unsigned resp = kRespSlverr;
  bool triggered_by_write = false;
  uint64_t trigger_lo = 0;
  uint64_t trigger_hi = 0;
  bool armed = false;
  uint64_t hits = 0;          // error responses issued
  uint64_t taken = 0;         // error responses taken by the design
  uint64_t first_addr = 0;    // request address of the first error response taken
  bool first_write = false;
};

// Error response taken by the design, one per beat
struct TakenError {
  uint64_t addr;  // request address of the burst
  bool write;
};

struct AxiIn {
  bool reset = false;  // reset asserted in this cycle
  bool aw_valid = false;
  uint32_t aw_id = 0;
  uint64_t aw_addr = 0;
  uint32_t aw_len = 0;
  uint32_t aw_size = 0;
  uint32_t aw_burst = 0;
  bool w_valid = false;
  const uint32_t* w_data = nullptr;  // 16 words, word k holds bytes 4k to 4k+3
  uint64_t w_strb = 0;
  bool w_last = false;
  bool b_ready = false;
  bool ar_valid = false;
  uint32_t ar_id = 0;
  uint64_t ar_addr = 0;
  uint32_t ar_len = 0;
  uint32_t ar_size = 0;
  uint32_t ar_burst = 0;
  bool r_ready = false;
};

struct AxiOut {
  bool aw_ready = false;
  bool w_ready = false;
  bool ar_ready = false;
  bool b_valid = false;
  uint32_t b_id = 0;
  uint32_t b_resp = 0;
  bool r_valid = false;
  uint32_t r_id = 0;
  std::array<uint32_t, kBeatBytes / 4> r_data{};
  uint32_t r_resp = 0;
  bool r_last = false;
};

struct AxiMemStats {
  uint64_t cycles = 0;
  uint64_t read_bursts = 0;
  uint64_t narrow_reads = 0;
  uint64_t read_beats = 0;
  uint64_t write_bursts = 0;
  uint64_t write_beats = 0;
  uint64_t error_responses = 0;
  uint32_t max_reads_in_flight = 0;
  uint32_t max_writes_in_flight = 0;
};

class AxiMem {
 public:
  AxiMem();

  // BACKDOOR
  void write_bytes(uint64_t addr, const uint8_t* data, size_t count);
  void fill(uint64_t addr, size_t count, uint8_t value);
  uint8_t read_byte(uint64_t addr) const;
  uint8_t write_count(uint64_t addr) const;
  void clear_write_counts();
  // Calls visit(addr) for every byte written through the port since the last clear
  template <typename Visit>
  void for_each_written(Visit visit) const {
    for (const auto& entry : pages_) {
      const Page& page = *entry.second;
      if (!page.any_written) continue;
      for (unsigned k = 0; k < kPageBytes; ++k) {
        if (page.count[k] != 0) visit(entry.first * kPageBytes + k, page.count[k]);
      }
    }
  }
  std::unordered_map<uint64_t, std::vector<uint8_t>> snapshot() const;

  // SETTINGS
  void configure(const AxiMemConfig& config);
  const AxiMemConfig& config() const { return config_; }
  ErrorInjection& injection() { return injection_; }
  // Every error response taken since the last clear, whatever injection gave it
  const std::vector<TakenError>& error_log() const { return error_log_; }
  void clear_error_log() { error_log_.clear(); }

  // CYCLE
  void step(const AxiIn& in, AxiOut& out);
  void abandon();  // reset of the interconnect: outstanding transfers are dropped
  bool idle() const;

  // CHECKS
  uint64_t error_count() const { return error_count_; }
  const std::vector<std::string>& errors() const { return errors_; }
  void set_echo(bool echo) { echo_ = echo; }
  void set_hazard_check(bool on) { hazard_check_ = on; }
  const AxiMemStats& stats() const { return stats_; }
  void clear_stats() { stats_ = AxiMemStats{}; }

 private:
  struct Page {
    std::array<uint8_t, kPageBytes> data{};
    std::array<uint8_t, kPageBytes> count{};
    bool any_written = false;
  };
  struct ReadBurst {
    uint32_t id;
    uint64_t addr;
    uint32_t beats;
    bool narrow;
    uint64_t ready_cycle;
    uint32_t beat = 0;
    uint64_t order;
  };
  struct WriteBurst {
    uint32_t id;
    uint64_t addr;
    uint32_t beats;
    uint32_t size;
    uint32_t beat = 0;
    bool error = false;
    uint64_t order;
  };
  struct WriteBeat {
    std::array<uint32_t, kBeatBytes / 4> data;
    uint64_t strb;
    bool last;
  };
  struct WriteResp {
    uint32_t id;
    uint32_t resp;
    uint64_t ready_cycle;
    uint64_t order;
    uint64_t addr;
    uint64_t bytes;
  };

  Page& page(uint64_t page_index);
  const Page* find_page(uint64_t page_index) const;
  void fail(const std::string& message);
  bool chance(double p);
  uint32_t latency(uint32_t low, uint32_t high);
  bool stall(uint32_t& hold, double p);
  bool in_error_range(uint64_t addr, uint64_t bytes, bool write) const;
  bool check_burst(const char* channel, uint32_t id, uint64_t addr, uint32_t len, uint32_t size,
                   uint32_t burst, bool read);
  void accept_write_beat(const WriteBeat& beat);
  void choose_read(AxiOut& out);
  void choose_write_resp(AxiOut& out);
  void fill_read_beat(const ReadBurst& burst, AxiOut& out);

  AxiMemConfig config_;
  ErrorInjection injection_;
  std::vector<TakenError> error_log_;
  std::mt19937_64 rng_;
  std::unordered_map<uint64_t, std::unique_ptr<Page>> pages_;

  std::deque<ReadBurst> reads_;        // accepted, not fully returned
  std::deque<WriteBurst> writes_;      // accepted AW awaiting W beats, in AW order
  std::deque<WriteBeat> early_beats_;  // W beats ahead of their AW
  std::deque<WriteResp> responses_;    // complete bursts awaiting B
  int active_read_ = -1;               // index into reads_ while a burst is being returned
  uint64_t order_ = 0;

  uint32_t aw_hold_ = 0;  // stall cycles left per channel
  uint32_t w_hold_ = 0;
  uint32_t ar_hold_ = 0;
  AxiOut presented_;  // outputs shown to the design in the current cycle
  uint64_t presented_r_addr_ = 0;
  uint64_t presented_b_addr_ = 0;
  uint64_t cycle_ = 0;
  uint64_t error_count_ = 0;
  std::vector<std::string> errors_;
  bool echo_ = true;
  bool hazard_check_ = true;
  AxiMemStats stats_;
};

}  // namespace dgs_tb

#endif

#include "axi_mem.h"

#include <algorithm>
#include <cstdio>
#include <sstream>

namespace dgs_tb {

AxiMem::AxiMem() : rng_(1) {}

// BACKDOOR

AxiMem::Page& AxiMem::page(uint64_t page_index) {
  auto found = pages_.find(page_index);
  if (found != pages_.end()) return *found->second;
  auto inserted = pages_.emplace(page_index, std::make_unique<Page>());
  return *inserted.first->second;
}

const AxiMem::Page* AxiMem::find_page(uint64_t page_index) const {
  auto found = pages_.find(page_index);
  return found == pages_.end() ? nullptr : found->second.get();
}

void AxiMem::write_bytes(uint64_t addr, const uint8_t* data, size_t count) {
  for (size_t k = 0; k < count; ++k) {
    page((addr + k) / kPageBytes).data[(addr + k) % kPageBytes] = data[k];
  }
}

void AxiMem::fill(uint64_t addr, size_t count, uint8_t value) {
  for (size_t k = 0; k < count; ++k) {
    page((addr + k) / kPageBytes).data[(addr + k) % kPageBytes] = value;
  }
}

uint8_t AxiMem::read_byte(uint64_t addr) const {
  const Page* found = find_page(addr / kPageBytes);
  return found ? found->data[addr % kPageBytes] : 0;
}

uint8_t AxiMem::write_count(uint64_t addr) const {
  const Page* found = find_page(addr / kPageBytes);
  return found ? found->count[addr % kPageBytes] : 0;
}

void AxiMem::clear_write_counts() {
  for (auto& entry : pages_) {
    if (!entry.second->any_written) continue;
    entry.second->count.fill(0);
    entry.second->any_written = false;
  }
}

std::unordered_map<uint64_t, std::vector<uint8_t>> AxiMem::snapshot() const {
  std::unordered_map<uint64_t, std::vector<uint8_t>> copy;
  for (const auto& entry : pages_) {
    copy.emplace(entry.first,
                 std::vector<uint8_t>(entry.second->data.begin(), entry.second->data.end()));
  }
  return copy;
}

// SETTINGS

void AxiMem::configure(const AxiMemConfig& config) {
  config_ = config;
  rng_.seed(config.seed);
  aw_hold_ = w_hold_ = ar_hold_ = 0;
}

bool AxiMem::chance(double p) {
  if (p <= 0.0) return false;
  return std::uniform_real_distribution<double>(0.0, 1.0)(rng_) < p;
}

uint32_t AxiMem::latency(uint32_t low, uint32_t high) {
  if (high <= low) return low;
  return std::uniform_int_distribution<uint32_t>(low, high)(rng_);
}

// With stall_run at 1 this draws exactly as chance(p) does, so older seeds keep their timing
bool AxiMem::stall(uint32_t& hold, double p) {
  if (hold > 0) {
    --hold;
    return true;
  }
  if (!chance(p)) return false;
  hold = latency(0, config_.stall_run > 0 ? config_.stall_run - 1 : 0);
  return true;
}

void AxiMem::fail(const std::string& message) {
  ++error_count_;
  std::ostringstream text;
  text << "axi_mem cycle " << cycle_ << ": " << message;
  if (errors_.size() < 100) errors_.push_back(text.str());
  if (echo_ && error_count_ <= 20) {
    std::printf("ERROR %s\n", text.str().c_str());
    std::fflush(stdout);
  }
}

bool AxiMem::in_error_range(uint64_t addr, uint64_t bytes, bool write) const {
  const ErrorInjection& inj = injection_;
  if (!inj.enabled) return false;
  if (write ? !inj.on_write : !inj.on_read) return false;
  if (inj.triggered_by_write && !inj.armed) return false;
  return addr < inj.hi && addr + bytes > inj.lo;
}

bool AxiMem::check_burst(const char* channel, uint32_t id, uint64_t addr, uint32_t len,
                         uint32_t size, uint32_t burst, bool read) {
  const bool narrow = read && size == 5 && len == 0;
  std::ostringstream where;
  where << channel << " id " << id << " addr 0x" << std::hex << addr << std::dec << " len " << len
        << " size " << size;
  if (burst != 1) fail(where.str() + ": burst type is not INCR");
  if (size != 6 && !narrow) fail(where.str() + ": size must be 6, or 5 for a one-beat read");
  const uint32_t beats = len + 1;
  if (!narrow && (beats > 16 || (beats & (beats - 1)) != 0)) {
    fail(where.str() + ": burst of " + std::to_string(beats) + " beats");
  }
  const uint64_t bytes = narrow ? kNarrowBytes : uint64_t(beats) * kBeatBytes;
  if (addr % bytes != 0) fail(where.str() + ": address not aligned to the burst size");
  if (addr / kPageBytes != (addr + bytes - 1) / kPageBytes) fail(where.str() + ": crosses 4 KB");
  return narrow;
}

// CYCLE

void AxiMem::abandon() {
  reads_.clear();
  writes_.clear();
  early_beats_.clear();
  responses_.clear();
  active_read_ = -1;
  presented_ = AxiOut{};
}

bool AxiMem::idle() const {
  return reads_.empty() && writes_.empty() && early_beats_.empty() && responses_.empty() &&
         !presented_.r_valid && !presented_.b_valid;
}

void AxiMem::accept_write_beat(const WriteBeat& beat) {
  WriteBurst& burst = writes_.front();
  const uint64_t beat_addr = burst.addr + uint64_t(burst.beat) * kBeatBytes;
  const bool last_expected = burst.beat + 1 == burst.beats;
  if (beat.last != last_expected) {
    std::ostringstream text;
    text << "W beat " << burst.beat << " of burst id " << burst.id << " at 0x" << std::hex
         << burst.addr << std::dec << " has WLAST " << beat.last;
    fail(text.str());
  }
  // Strobes may only name lanes that the beat addresses
  const uint64_t lanes = burst.size >= 6 ? ~0ull : ((1ull << (1u << burst.size)) - 1)
                                                       << (beat_addr % kBeatBytes);
  if (beat.strb & ~lanes) {
    std::ostringstream text;
    text << "W beat " << burst.beat << " of burst at 0x" << std::hex << burst.addr
         << " has strobes 0x" << beat.strb << " outside lanes 0x" << lanes;
    fail(text.str());
  }
  if (!burst.error) {
    for (unsigned k = 0; k < kBeatBytes; ++k) {
      if (!((beat.strb >> k) & 1u)) continue;
      Page& target = page((beat_addr + k) / kPageBytes);
      const unsigned offset = (beat_addr + k) % kPageBytes;
      target.data[offset] = uint8_t(beat.data[k / 4] >> (8 * (k % 4)));
      if (target.count[offset] != 255) ++target.count[offset];
      target.any_written = true;
    }
  }
  ++stats_.write_beats;
  ++burst.beat;
  if (burst.beat == burst.beats) {
    WriteResp resp;
    resp.id = burst.id;
    resp.resp = burst.error ? injection_.resp : kRespOkay;
    resp.ready_cycle = cycle_ + latency(config_.write_latency_min, config_.write_latency_max);
    resp.order = burst.order;
    resp.addr = burst.addr;
    resp.bytes = uint64_t(burst.beats) * kBeatBytes;
    responses_.push_back(resp);
    writes_.pop_front();
  }
}

void AxiMem::fill_read_beat(const ReadBurst& burst, AxiOut& out) {
  const uint64_t beat_addr =
      burst.narrow ? burst.addr : burst.addr + uint64_t(burst.beat) * kBeatBytes;
  const uint64_t line = beat_addr & ~uint64_t(kBeatBytes - 1);
  const unsigned bytes = burst.narrow ? kNarrowBytes : kBeatBytes;
  const bool error = in_error_range(beat_addr, bytes, false);
  uint8_t lanes[kBeatBytes];
  for (unsigned k = 0; k < kBeatBytes; ++k) {
    const bool inside = line + k >= beat_addr && line + k < beat_addr + bytes;
    // Lanes outside a narrow transfer carry noise, so that a client reading the wrong half fails
    lanes[k] = (inside && !error) ? read_byte(line + k) : uint8_t(rng_());
  }
  for (unsigned w = 0; w < kBeatBytes / 4; ++w) {
    out.r_data[w] = uint32_t(lanes[4 * w]) | uint32_t(lanes[4 * w + 1]) << 8 |
                    uint32_t(lanes[4 * w + 2]) << 16 | uint32_t(lanes[4 * w + 3]) << 24;
  }
  out.r_valid = true;
  out.r_id = burst.id;
  out.r_last = burst.narrow || burst.beat + 1 == burst.beats;
  out.r_resp = error ? injection_.resp : kRespOkay;
  presented_r_addr_ = burst.addr;
  if (error) {
    ++stats_.error_responses;
    ++injection_.hits;
  }
}

void AxiMem::choose_read(AxiOut& out) {
  out.r_valid = false;
  int pick = -1;
  if (!config_.interleave && active_read_ >= 0) {
    pick = active_read_;
  } else if (!reads_.empty()) {
    std::vector<int> eligible;
    for (size_t i = 0; i < reads_.size(); ++i) {
      bool oldest_of_id = true;
      for (size_t j = 0; j < i; ++j) {
        if (reads_[j].id == reads_[i].id) oldest_of_id = false;
      }
      if (!oldest_of_id) continue;
      if (!config_.reorder) {
        if (i == 0 && reads_[0].ready_cycle <= cycle_) eligible.push_back(0);
        break;
      }
      if (reads_[i].ready_cycle <= cycle_) eligible.push_back(int(i));
    }
    if (!eligible.empty()) {
      pick = eligible[std::uniform_int_distribution<size_t>(0, eligible.size() - 1)(rng_)];
    }
  }
  if (pick < 0 || chance(config_.r_gap)) return;
  active_read_ = pick;
  fill_read_beat(reads_[pick], out);
}

void AxiMem::choose_write_resp(AxiOut& out) {
  out.b_valid = false;
  if (responses_.empty() || chance(config_.b_gap)) return;
  std::vector<size_t> eligible;
  for (size_t i = 0; i < responses_.size(); ++i) {
    bool oldest_of_id = true;
    for (size_t j = 0; j < i; ++j) {
      if (responses_[j].id == responses_[i].id) oldest_of_id = false;
    }
    if (!oldest_of_id) continue;
    if (!config_.reorder) {
      if (i == 0 && responses_[0].ready_cycle <= cycle_) eligible.push_back(0);
      break;
    }
    if (responses_[i].ready_cycle <= cycle_) eligible.push_back(i);
  }
  if (eligible.empty()) return;
  const size_t pick =
      eligible[std::uniform_int_distribution<size_t>(0, eligible.size() - 1)(rng_)];
  WriteResp resp = responses_[pick];
  responses_.erase(responses_.begin() + long(pick));
  responses_.push_front(resp);
  presented_b_addr_ = resp.addr;
  out.b_valid = true;
  out.b_id = resp.id;
  out.b_resp = resp.resp;
}

void AxiMem::step(const AxiIn& in, AxiOut& out) {
  if (in.reset) {
    abandon();
    out = presented_;
    return;
  }
  ++cycle_;
  ++stats_.cycles;

  // HANDSHAKES OF THE ENDING CYCLE
  const bool aw_fire = in.aw_valid && presented_.aw_ready;
  const bool w_fire = in.w_valid && presented_.w_ready;
  const bool ar_fire = in.ar_valid && presented_.ar_ready;
  const bool r_fire = presented_.r_valid && in.r_ready;
  const bool b_fire = presented_.b_valid && in.b_ready;

  // first error response taken
  for (int channel = 0; channel < 2; ++channel) {
    const bool write = channel == 1;
    const bool taken = write ? b_fire && presented_.b_resp != kRespOkay
                             : r_fire && presented_.r_resp != kRespOkay;
    if (!taken) continue;
    error_log_.push_back(TakenError{write ? presented_b_addr_ : presented_r_addr_, write});
    if (injection_.taken++ == 0) {
      injection_.first_addr = write ? presented_b_addr_ : presented_r_addr_;
      injection_.first_write = write;
    }
  }

  // R beat taken
  if (r_fire) {
    ReadBurst& burst = reads_[active_read_];
    ++stats_.read_beats;
    ++burst.beat;
    if (burst.narrow || burst.beat == burst.beats) {
      reads_.erase(reads_.begin() + active_read_);
      active_read_ = -1;
    } else if (config_.interleave) {
      active_read_ = -1;
    }
  }

  // B taken, the presented response sits at the front
  if (b_fire) responses_.pop_front();

  // AR
  if (ar_fire) {
    ReadBurst burst;
    burst.id = in.ar_id;
    burst.addr = in.ar_addr;
    burst.narrow = check_burst("AR", in.ar_id, in.ar_addr, in.ar_len, in.ar_size, in.ar_burst,
                               true);
    burst.beats = burst.narrow ? 1 : in.ar_len + 1;
    burst.ready_cycle =
        cycle_ + latency(config_.read_latency_min, config_.read_latency_max);
    burst.order = order_++;
    for (const ReadBurst& other : reads_) {
      if (other.id == in.ar_id) {
        fail("AR id " + std::to_string(in.ar_id) + " reused while a read with it is in flight");
        break;
      }
    }
    const uint64_t bytes = burst.narrow ? kNarrowBytes : uint64_t(burst.beats) * kBeatBytes;
    if (hazard_check_) {
      auto overlaps = [&](uint64_t addr, uint64_t size) {
        return in.ar_addr < addr + size && in.ar_addr + bytes > addr;
      };
      bool hazard = false;
      for (const WriteBurst& w : writes_) hazard |= overlaps(w.addr, uint64_t(w.beats) * kBeatBytes);
      for (const WriteResp& r : responses_) hazard |= overlaps(r.addr, r.bytes);
      if (hazard) {
        std::ostringstream text;
        text << "AR addr 0x" << std::hex << in.ar_addr << std::dec
             << " reads bytes of a write that has no response yet";
        fail(text.str());
      }
    }
    reads_.push_back(burst);
    ++stats_.read_bursts;
    if (burst.narrow) ++stats_.narrow_reads;
    stats_.max_reads_in_flight =
        std::max<uint32_t>(stats_.max_reads_in_flight, uint32_t(reads_.size()));
  }

  // AW
  if (aw_fire) {
    check_burst("AW", in.aw_id, in.aw_addr, in.aw_len, in.aw_size, in.aw_burst, false);
    WriteBurst burst;
    burst.id = in.aw_id;
    burst.addr = in.aw_addr;
    burst.beats = in.aw_len + 1;
    burst.size = in.aw_size;
    burst.order = order_++;
    ErrorInjection& inj = injection_;
    const uint64_t bytes = uint64_t(burst.beats) * kBeatBytes;
    if (inj.enabled && inj.triggered_by_write && !inj.armed && in.aw_addr < inj.trigger_hi &&
        in.aw_addr + bytes > inj.trigger_lo) {
      inj.armed = true;
    }
    burst.error = in_error_range(in.aw_addr, bytes, true);
    if (burst.error) {
      ++stats_.error_responses;
      ++inj.hits;
    }
    writes_.push_back(burst);
    ++stats_.write_bursts;
    while (!early_beats_.empty() && !writes_.empty()) {
      WriteBeat beat = early_beats_.front();
      early_beats_.pop_front();
      accept_write_beat(beat);
    }
  }

  // W
  if (w_fire) {
    WriteBeat beat;
    for (unsigned k = 0; k < kBeatBytes / 4; ++k) beat.data[k] = in.w_data[k];
    beat.strb = in.w_strb;
    beat.last = in.w_last;
    if (writes_.empty()) {
      early_beats_.push_back(beat);
    } else {
      accept_write_beat(beat);
    }
  }
  stats_.max_writes_in_flight = std::max<uint32_t>(
      stats_.max_writes_in_flight, uint32_t(writes_.size() + responses_.size()));

  // NEXT OUTPUTS
  AxiOut next = presented_;
  next.aw_ready = !stall(aw_hold_, config_.aw_stall);
  next.w_ready = !stall(w_hold_, config_.w_stall);
  next.ar_ready = !stall(ar_hold_, config_.ar_stall);
  if (!presented_.r_valid || r_fire) choose_read(next);
  if (!presented_.b_valid || b_fire) choose_write_resp(next);
  presented_ = next;
  out = presented_;
}

}  // namespace dgs_tb

// Unit testbench for cll_tx_packer and cll_credit_mgr

#include <verilated.h>

#include <algorithm>
#include <cstdarg>
#include <array>
#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <deque>
#include <memory>
#include <string>
#include <type_traits>
#include <vector>

#include "Vcll_packer_tb.h"

#ifndef TB_NUM_VC
#define TB_NUM_VC 4
#endif
#ifndef TB_RX_VC_SLOTS
#define TB_RX_VC_SLOTS 512
#endif

namespace {

constexpr int kVc = TB_NUM_VC;
constexpr int kRxSlots = TB_RX_VC_SLOTS;
constexpr int kFlitSlots = 14;
constexpr int kWordSlots = 4;
constexpr int kMsgMaxSlots = 16;
constexpr int kSlotWords = 4;  // 32-bit words per 16-byte slot
constexpr uint32_t kAccMask = 1023;
constexpr double kFillTarget = 0.97;
constexpr int kNullRun = 2000;  // null words in a scripted case

using Slot = std::array<uint32_t, kSlotWords>;

// Bit access on Verilator port types
template <typename T>
typename std::enable_if<std::is_integral<T>::value, uint32_t>::type get_bits(const T& value,
                                                                            int low, int width) {
  return static_cast<uint32_t>((static_cast<uint64_t>(value) >> low) &
                               ((width >= 32) ? 0xffffffffull : ((1ull << width) - 1)));
}

template <std::size_t N>
uint32_t get_bits(const VlWide<N>& value, int low, int width) {
  uint64_t word = value[low / 32];
  if (low / 32 + 1 < static_cast<int>(N)) word |= static_cast<uint64_t>(value[low / 32 + 1]) << 32;
  return static_cast<uint32_t>((word >> (low % 32)) &
                               ((width >= 32) ? 0xffffffffull : ((1ull << width) - 1)));
}

template <typename T>
typename std::enable_if<std::is_integral<T>::value>::type set_bits(T& target, int low, int width,
                                                                   uint64_t value) {
  const uint64_t mask = ((width >= 64) ? ~0ull : ((1ull << width) - 1)) << low;
  uint64_t current = static_cast<uint64_t>(target);
  current = (current & ~mask) | ((value << low) & mask);
  target = static_cast<T>(current);
}

template <std::size_t N>
void set_bits(VlWide<N>& target, int low, int width, uint64_t value) {
  for (int i = 0; i < width; i++) {
    const int bit = low + i;
    const uint32_t mask = 1u << (bit % 32);
    if ((value >> i) & 1) {
      target[bit / 32] |= mask;
    } else {
      target[bit / 32] &= ~mask;
    }
  }
}

struct Rng {
  uint64_t state;
  explicit Rng(uint64_t seed) : state(seed * 0x9e3779b97f4a7c15ull + 1) {}
  uint64_t next() {
    state ^= state >> 12;
    state ^= state << 25;
    state ^= state >> 27;
    return state * 0x2545f4914f6cdd1dull;
  }
  int range(int low, int high) { return low + static_cast<int>(next() % (high - low + 1)); }
  bool chance(double p) { return (next() >> 11) * (1.0 / 9007199254740992.0) < p; }
};

struct Message {
  uint64_t id = 0;
  std::vector<Slot> slots;
  bool touched = false;  // a beat of it was accepted
};

struct Beat {
  std::array<uint32_t, 16> data{};
  uint64_t keep = 0;
  bool last = false;
  int kept = 0;
  int pause = 0;
  uint64_t msg = 0;
  bool empty_msg = false;
  bool long_trigger = false;
  bool empty_end = false;  // TLAST beat without a slot closing a non-empty message
};

struct Mode {
  std::string name;
  int cycles = 20000;
  int warmup = 2000;
  int interval_min = 2;
  int interval_max = 2;
  double line_rate = 0.0;  // when set, flit slots follow this mean interval
  bool measure_fill = false;
  std::array<int, 8> len_min{};
  std::array<int, 8> len_max{};
  bool dense = true;     // every beat carries min(4, remaining) slots from slot 0
  bool half_rate = false;
  double p_gap = 0.0;
  int gap_max = 1;
  double p_null_beat = 0.0;
  double p_empty_end = 0.0;
  double p_empty_msg = 0.0;
  double p_long_msg = 0.0;
  int fresh_count = 0;
  int reset_count = 0;
  int flit_delay = 40;
  int credit_delay = 40;
  int drain_min = 0;
  int drain_max = 4;
  long fresh_at = -1;        // one extra partner restart at this cycle
  bool check_order = false;  // after warmup every channel always has a full flit
  int null_case = 0;         // channel 0 follows a scripted null-word case
};

struct Channel {
  std::deque<Beat> beats;
  std::deque<Message> expected;
  bool offering = false;
  int wait = 0;
  Beat current;
  uint64_t next_id = 1;
  // Model of the packer's view
  bool open_msg = false;
  bool discarding = false;
  long in_packer = 0;  // slots accepted and not yet taken
  std::vector<Slot> partial;
  // Credit model
  uint32_t sent = 0;
  uint32_t limit = 0;
  bool limit_valid = false;
  bool seen_first_credit = false;
  long total_sent = 0;
  // Receive buffer model
  int used = 0;
  uint32_t freed_total = 0;
  // Kept slots of the open message, the newest of which is held back
  int open_slots = 0;
};

struct InFlight {
  long due;
  int vc;
  int slots;
};

struct CreditMsg {
  long due;
  int vc;
  uint32_t credit;
};

class Checks {
 public:
  void expect(bool ok, const std::string& category, const char* fmt, ...) {
    auto& entry = find(category);
    entry.checked = true;
    if (ok) return;
    entry.failures++;
    if (entry.failures <= 5) {
      va_list args;
      va_start(args, fmt);
      std::printf("  ERROR [%s] ", category.c_str());
      std::vprintf(fmt, args);
      std::printf("\n");
      va_end(args);
    }
  }
  // Record a category that must have been exercised at least once
  void require(const std::string& category, bool ok, const std::string& detail) {
    auto& entry = find(category);
    entry.checked = true;
    if (!ok) {
      entry.failures++;
      std::printf("  ERROR [%s] %s\n", category.c_str(), detail.c_str());
    }
  }
  void report(const std::string& test, int& passed, int& failed) const {
    for (const auto& entry : entries_) {
      const bool ok = entry.checked && entry.failures == 0;
      std::printf("  %-4s %s: %s", ok ? "ok" : "FAIL", test.c_str(), entry.name.c_str());
      if (entry.failures) std::printf(" (%ld errors)", entry.failures);
      std::printf("\n");
      (ok ? passed : failed)++;
    }
  }

 private:
  struct Entry {
    std::string name;
    long failures = 0;
    bool checked = false;
  };
  Entry& find(const std::string& name) {
    for (auto& entry : entries_)
      if (entry.name == name) return entry;
    entries_.push_back(Entry{name});
    return entries_.back();
  }
  std::vector<Entry> entries_;
};

// The model follows the flit, message and credit rules, not the RTL's
// internals. Taken flits reach a receive buffer model after a delay and its
// credit fields come back after another, so the loop runs through both halves
// of the credit manager.
class Bench {
 public:
  Bench(const Mode& mode, uint64_t seed) : mode_(mode), rng_(seed) {
    context_ = std::make_unique<VerilatedContext>();
    context_->randReset(2);
    context_->randSeed(static_cast<int>(seed & 0x7fffffff));
    // A failed assertion is counted by the bench instead of stopping it
    context_->fatalOnError(false);
    top_ = std::make_unique<Vcll_packer_tb>(context_.get());
    channels_.resize(kVc);
  }

  void run(int& passed, int& failed) {
    std::printf("test %s (NUM_VC %d, RX_VC_SLOTS %d)\n", mode_.name.c_str(), kVc, kRxSlots);
    reset();
    plan_fresh();
    if (mode_.null_case) script_null_case();
    next_slot_ = 5;
    const long limit = mode_.cycles + 400000;
    long cycle = 0;
    bool drained = false;
    long idle_start = -1;
    for (; cycle < limit; cycle++) {
      step(cycle);
      if (context_->gotError()) {
        std::printf("  simulation error at cycle %ld\n", cycle);
        break;
      }
      // Once the receive buffers are empty, wait until every channel's
      // credit field has come round again
      if (cycle >= mode_.cycles && all_delivered() && receive_idle()) {
        if (idle_start < 0) idle_start = cycle;
        if (cycle > idle_start + mode_.credit_delay + 2 * kVc * mode_.interval_max + 10) {
          drained = true;
          break;
        }
      } else {
        idle_start = -1;
      }
    }
    const bool error = context_->gotError();
    checks_.require("no assertion or simulation error", !error, "");
    checks_.require("cycle watchdog", drained,
                    error ? "run stopped early by a simulation error"
                          : "traffic did not drain within " + std::to_string(limit) + " cycles");
    if (drained) final_checks();
    summary(cycle);
    checks_.report(mode_.name, passed, failed);
    top_->final();
  }

 private:
  void reset() {
    top_->clk_i = 0;
    top_->rst_ni = 0;
    top_->eval();
    for (int i = 0; i < 4; i++) {
      top_->clk_i = 1;
      top_->eval();
      top_->clk_i = 0;
      top_->eval();
    }
    top_->rst_ni = 1;
    top_->eval();
  }

  void plan_fresh() {
    if (mode_.fresh_at >= 0) fresh_cycles_.push_back(mode_.fresh_at);
    for (int i = 0; i < mode_.fresh_count; i++) {
      fresh_cycles_.push_back((i + 1) * mode_.cycles / (mode_.fresh_count + 1) +
                              rng_.range(0, 200));
    }
    // Core resets fall between the restarts and last a few cycles
    for (int i = 0; i < mode_.reset_count; i++) {
      const long start = (i + 1) * mode_.cycles / (mode_.reset_count + 1) + mode_.cycles / 8 +
                         rng_.range(0, 200);
      reset_windows_.push_back({start, start + rng_.range(1, 6)});
    }
  }

  bool in_reset(long cycle) const {
    for (const auto& window : reset_windows_)
      if (cycle >= window.first && cycle < window.second) return true;
    return false;
  }

  // A core reset loses everything in flight, and the sources restart with it
  void apply_reset() {
    resets_seen_++;
    after_fresh_ = false;
    for (auto& ch : channels_) {
      lost_ += static_cast<long>(ch.expected.size());
      ch.expected.clear();
      ch.beats.clear();
      ch.offering = false;
      ch.wait = 0;
      ch.partial.clear();
      ch.open_msg = false;
      ch.discarding = false;
      ch.in_packer = 0;
      ch.sent = 0;
      ch.limit_valid = false;
      ch.seen_first_credit = false;
      ch.open_slots = 0;
      ch.used = 0;
      ch.freed_total = 0;
    }
    flit_line_.clear();
    credit_line_.clear();
    rotation_ = 0;
  }

  // Message and beat generation
  void generate(int vc) {
    Channel& ch = channels_[vc];
    Message msg;
    msg.id = ch.next_id++;
    int slots = rng_.range(mode_.len_min[vc], mode_.len_max[vc]);
    if (rng_.chance(mode_.p_long_msg)) slots = rng_.range(kMsgMaxSlots + 1, kMsgMaxSlots + 4);
    if (rng_.chance(mode_.p_empty_msg)) slots = 0;
    for (int s = 0; s < slots; s++) {
      Slot slot;
      slot[0] = (static_cast<uint32_t>(vc) << 28) | (static_cast<uint32_t>(msg.id & 0xfffff) << 8) |
                static_cast<uint32_t>(s);
      for (int w = 1; w < kSlotWords; w++) slot[w] = static_cast<uint32_t>(rng_.next());
      msg.slots.push_back(slot);
    }

    const bool empty_end = slots > 0 && rng_.chance(mode_.p_empty_end);
    int remaining = slots;
    int done = 0;
    while (remaining > 0) {
      if (rng_.chance(mode_.p_null_beat)) {
        Beat beat = null_beat(msg.id);
        beat.pause = pause();
        ch.beats.push_back(beat);
      }
      const int take = mode_.dense ? std::min(kWordSlots, remaining)
                                   : std::min(remaining, rng_.range(1, kWordSlots));
      std::array<int, kWordSlots> order{0, 1, 2, 3};
      if (!mode_.dense) {
        for (int i = kWordSlots - 1; i > 0; i--) std::swap(order[i], order[rng_.range(0, i)]);
        std::sort(order.begin(), order.begin() + take);
      }
      Beat beat = null_beat(msg.id);
      for (int i = 0; i < take; i++) {
        const int position = order[i];
        beat.keep |= 0xffffull << (16 * position);
        for (int w = 0; w < kSlotWords; w++)
          beat.data[position * kSlotWords + w] = msg.slots[done + i][w];
      }
      beat.kept = take;
      beat.long_trigger = done <= kMsgMaxSlots && done + take > kMsgMaxSlots;
      done += take;
      remaining -= take;
      beat.last = remaining == 0 && !empty_end;
      beat.pause = pause();
      ch.beats.push_back(beat);
    }
    if (empty_end) {
      Beat beat = null_beat(msg.id);
      beat.last = true;
      beat.empty_end = true;
      beat.pause = rng_.range(10, 60);
      ch.beats.push_back(beat);
      empty_end_beats_++;
    }
    if (slots == 0) {
      Beat beat = null_beat(msg.id);
      beat.last = true;
      beat.empty_msg = true;
      beat.pause = pause();
      ch.beats.push_back(beat);
    } else {
      ch.expected.push_back(msg);
    }
  }

  // Channel 0 script, started once the other channels are backlogged
  //   1: a 2-slot message with TLAST, then null words
  //   2: 6 kept slots over two words without TLAST, null words, a null
  //      word with TLAST, then null words again
  //   3: a 2-slot message with TLAST, then empty messages
  void script_null_case() {
    Channel& ch = channels_[0];
    Message msg;
    msg.id = ch.next_id++;
    const int slots = mode_.null_case == 2 ? 6 : 2;
    for (int s = 0; s < slots; s++) {
      Slot slot;
      slot[0] = (static_cast<uint32_t>(msg.id & 0xfffff) << 8) | static_cast<uint32_t>(s);
      for (int w = 1; w < kSlotWords; w++) slot[w] = static_cast<uint32_t>(rng_.next());
      msg.slots.push_back(slot);
    }
    ch.expected.push_back(msg);

    // Kept positions spread over the word, so null slots are dropped as well
    const std::vector<std::vector<int>> words =
        mode_.null_case == 2 ? std::vector<std::vector<int>>{{0, 1, 3}, {0, 2, 3}}
                             : std::vector<std::vector<int>>{{1, 3}};
    int done = 0;
    for (size_t i = 0; i < words.size(); i++) {
      Beat beat = null_beat(msg.id);
      for (int position : words[i]) {
        beat.keep |= 0xffffull << (16 * position);
        for (int w = 0; w < kSlotWords; w++)
          beat.data[position * kSlotWords + w] = msg.slots[done][w];
        done++;
      }
      beat.kept = static_cast<int>(words[i].size());
      beat.last = mode_.null_case != 2 && i + 1 == words.size();
      beat.pause = i == 0 ? mode_.warmup : 0;
      ch.beats.push_back(beat);
    }

    for (int i = 0; i < kNullRun; i++) {
      Beat beat = null_beat(msg.id);
      if (mode_.null_case == 3) {
        beat.last = true;
        beat.empty_msg = true;
      }
      ch.beats.push_back(beat);
    }
    if (mode_.null_case == 2) {
      Beat end = null_beat(msg.id);
      end.last = true;
      end.empty_end = true;
      ch.beats.push_back(end);
      for (int i = 0; i < kNullRun / 4; i++) ch.beats.push_back(null_beat(msg.id));
    }
  }

  Beat null_beat(uint64_t msg) {
    Beat beat;
    for (auto& word : beat.data) word = static_cast<uint32_t>(rng_.next());
    beat.msg = msg;
    return beat;
  }

  int pause() {
    int cycles = rng_.chance(mode_.p_gap) ? rng_.range(1, mode_.gap_max) : 0;
    if (mode_.half_rate) cycles = std::max(cycles, 1);
    return cycles;
  }

  // One clock cycle: drive, evaluate, check against the model, advance
  void step(long cycle) {
    const bool resetting = in_reset(cycle);
    const bool fresh = !resetting && std::find(fresh_cycles_.begin(), fresh_cycles_.end(), cycle) !=
                                         fresh_cycles_.end();
    if (resetting && top_->rst_ni) apply_reset();
    top_->rst_ni = !resetting;
    top_->partner_fresh_i = fresh;

    // Sources
    for (int vc = 0; vc < kVc; vc++) {
      Channel& ch = channels_[vc];
      if (!ch.offering) {
        if (ch.wait > 0) {
          ch.wait--;
        } else {
          if (ch.beats.empty() && cycle < mode_.cycles && !(mode_.null_case && vc == 0)) generate(vc);
          if (!ch.beats.empty()) {
            ch.current = ch.beats.front();
            ch.beats.pop_front();
            if (ch.current.pause > 0) {
              ch.wait = ch.current.pause - 1;
              ch.current.pause = 0;
              ch.beats.push_front(ch.current);
            } else {
              ch.offering = true;
            }
          }
        }
      }
      set_bits(top_->s_axis_tvalid_i, vc, 1, ch.offering);
      set_bits(top_->s_axis_tlast_i, vc, 1, ch.offering && ch.current.last);
      set_bits(top_->s_axis_tkeep_i, vc * 64, 32, ch.current.keep & 0xffffffffull);
      set_bits(top_->s_axis_tkeep_i, vc * 64 + 32, 32, ch.current.keep >> 32);
      for (int w = 0; w < 16; w++) set_bits(top_->s_axis_tdata_i, vc * 512 + 32 * w, 32, ch.current.data[w]);
    }

    // Consumer flit slot
    const bool slot = cycle >= next_slot_ && !resetting;
    top_->flit_ready_i = slot;
    top_->credit_field_take_i = slot;

    // Credit fields coming back, never in a restart cycle
    bool fb_valid = false;
    CreditMsg fb{};
    if (!fresh && !resetting && !credit_line_.empty() && credit_line_.front().due <= cycle) {
      fb = credit_line_.front();
      credit_line_.pop_front();
      fb_valid = true;
    }
    top_->fb_valid_i = fb_valid;
    top_->fb_vc_i = fb_valid ? fb.vc : 0;
    top_->fb_credit_i = fb_valid ? fb.credit : 0;

    // Receive buffer drain
    std::array<int, 8> freed{};
    for (int vc = 0; vc < kVc; vc++) {
      freed[vc] = std::min(channels_[vc].used, rng_.range(mode_.drain_min, mode_.drain_max));
      set_bits(top_->rx_freed_i, vc * 3, 3, freed[vc]);
      set_bits(top_->rx_used_i, vc * 10, 10, channels_[vc].used);
    }

    top_->eval();

    if (resetting) {
      checks_.expect(top_->s_axis_tready_o == 0 && !top_->flit_valid_o,
                     "nothing accepted or offered in reset", "cycle %ld tready %x flit_valid %d", cycle,
                     static_cast<unsigned>(top_->s_axis_tready_o), top_->flit_valid_o);
    }
    if (!resetting && reset_ended_ == cycle) {
      for (int vc = 0; vc < kVc; vc++) {
        if (channels_[vc].offering) first_cycle_offers_++;
      }
    }
    if (resetting) reset_ended_ = cycle + 1;

    // Credit offered to the packer
    for (int vc = 0; vc < kVc; vc++) {
      const Channel& ch = channels_[vc];
      const uint32_t avail = get_bits(top_->credit_avail_o, vc * 10, 10);
      const uint32_t model = ch.limit_valid ? ((ch.limit - ch.sent) & kAccMask) : 0;
      checks_.expect(avail == model, "credit offered matches model",
                     "cycle %ld vc %d avail %u model %u", cycle, vc, avail, model);
      checks_.expect(avail <= 512, "credit offered within 0..512", "cycle %ld vc %d avail %u",
                     cycle, vc, avail);
      if (ch.limit_valid && !ch.seen_first_credit) {
        channels_[vc].seen_first_credit = true;
        if (!after_fresh_) {
          checks_.expect(avail == static_cast<uint32_t>(kRxSlots), "start-up credit is RX_VC_SLOTS",
                         "vc %d avail %u", vc, avail);
        }
      }
    }

    // Credit field for the outgoing flit
    {
      const uint32_t field_vc = top_->credit_field_vc_o;
      const uint32_t field_credit = top_->credit_field_credit_o;
      const uint32_t model = ((kRxSlots + channels_[rotation_].freed_total) & kAccMask) >> 2;
      checks_.expect(field_vc == static_cast<uint32_t>(rotation_) && field_credit == model,
                     "credit field matches model", "cycle %ld field vc %u credit %u, model vc %d %u",
                     cycle, field_vc, field_credit, rotation_, model);
    }

    // Source handshakes
    bool expect_empty = false;
    bool expect_long = false;
    bool expect_dropped = false;
    for (int vc = 0; vc < kVc; vc++) {
      Channel& ch = channels_[vc];
      const bool ready = get_bits(top_->s_axis_tready_o, vc, 1);
      const uint32_t take = get_bits(top_->credit_take_o, vc * 3, 3);
      const bool stall = get_bits(top_->stall_credit_o, vc, 1);
      checks_.expect(!stall || (ch.offering && !ready), "credit stall only on a held word",
                     "cycle %ld vc %d", cycle, vc);
      if (stall) stalls_++;
      if (mode_.measure_fill && cycle >= mode_.warmup && cycle < mode_.cycles && ch.offering) {
        window_offers_++;
        if (!ready) window_held_++;
      }
      if (!(ch.offering && ready)) {
        checks_.expect(take == 0, "credit taken matches accepted slots",
                       "cycle %ld vc %d take %u without a transfer", cycle, vc, take);
        continue;
      }
      const Beat& beat = ch.current;
      const bool packing = !ch.discarding;
      checks_.expect(take == static_cast<uint32_t>(packing ? beat.kept : 0),
                     "credit taken matches accepted slots", "cycle %ld vc %d take %u kept %d", cycle,
                     vc, take, packing ? beat.kept : 0);
      if (packing) {
        checks_.expect(beat.kept == 0 || ch.limit_valid, "nothing packed before the first credit",
                       "cycle %ld vc %d", cycle, vc);
        if (beat.empty_msg) expect_empty = true;
        if (beat.long_trigger) expect_long = true;
        if (beat.empty_end) empty_end_taken_++;
        if (mode_.null_case && vc == 0) null_word_rule(cycle, beat);
        ch.sent = (ch.sent + beat.kept) & kAccMask;
        ch.total_sent += beat.kept;
        ch.in_packer += beat.kept;
        ch.open_msg = !beat.last;
        if (!ch.expected.empty() && ch.expected.back().id == beat.msg) ch.expected.back().touched = true;
      } else if (beat.last) {
        ch.discarding = false;
      }
      ch.offering = false;
    }

    // Consumer
    if (slot) {
      const bool valid = top_->flit_valid_o;
      const bool window = mode_.measure_fill && cycle >= mode_.warmup && cycle < mode_.cycles;
      if (valid) {
        take_flit(cycle, window);
      } else if (window) {
        bubbles_++;
      }
      if (window) flit_slots_++;
      credit_line_.push_back(CreditMsg{cycle + mode_.credit_delay,
                                       static_cast<int>(top_->credit_field_vc_o),
                                       top_->credit_field_credit_o});
      rotation_ = (rotation_ + 1) % kVc;
      slot_index_++;
      if (mode_.line_rate > 0.0) {
        next_slot_ = 5 + static_cast<long>(slot_index_ * mode_.line_rate);
      } else {
        next_slot_ = cycle + rng_.range(mode_.interval_min, mode_.interval_max);
      }
    }

    // Restart of the partner
    if (fresh) {
      for (int vc = 0; vc < kVc; vc++) {
        Channel& ch = channels_[vc];
        if (ch.in_packer > 0 || ch.open_msg || ch.discarding) expect_dropped = true;
      }
    }

    checks_.expect(top_->msg_empty_o == expect_empty, "message events", "cycle %ld msg_empty %d model %d",
                   cycle, top_->msg_empty_o, expect_empty);
    checks_.expect(top_->msg_long_o == expect_long, "message events", "cycle %ld msg_long %d model %d",
                   cycle, top_->msg_long_o, expect_long);
    checks_.expect(top_->msg_dropped_o == expect_dropped, "message events",
                   "cycle %ld msg_dropped_fresh %d model %d", cycle, top_->msg_dropped_o,
                   expect_dropped);
    if (expect_empty) empty_msgs_++;
    if (expect_long) long_msgs_++;

    // Receive side model
    for (int vc = 0; vc < kVc; vc++) {
      Channel& ch = channels_[vc];
      const int used_before = ch.used;
      ch.used -= freed[vc];
      ch.freed_total = (ch.freed_total + freed[vc]) & kAccMask;
      if (fresh) ch.freed_total = (static_cast<uint32_t>(freed[vc] - used_before)) & kAccMask;
    }
    // The receive pipeline is empty when the partner restarts
    if (fresh) flit_line_.clear();
    while (!flit_line_.empty() && flit_line_.front().due <= cycle) {
      const InFlight& flit = flit_line_.front();
      Channel& ch = channels_[flit.vc];
      ch.used += flit.slots;
      checks_.expect(ch.used <= kRxSlots, "receive buffer never overflows",
                     "cycle %ld vc %d used %d", cycle, flit.vc, ch.used);
      flit_line_.pop_front();
    }
    if (fb_valid) {
      channels_[fb.vc].limit = (fb.credit << 2) & kAccMask;
      channels_[fb.vc].limit_valid = true;
    }

    if (fresh) apply_fresh(cycle);

    top_->clk_i = 1;
    top_->eval();
    top_->clk_i = 0;
    top_->eval();
  }

  // Eligibility rule for channel 0's accepted words. A word counts when it
  // brings a kept slot or ends a message with slots; any other word counts as
  // none, so the part-filled flit is eligible from the next cycle and must be
  // taken within one round robin turn: the flit already on offer and one of
  // every other channel.
  void null_word_rule(long cycle, const Beat& beat) {
    Channel& ch = channels_[0];
    const bool counts = beat.kept > 0 || (beat.last && ch.open_slots > 0);
    const long held_before = ch.open_slots > 0 ? 1 : 0;
    if (beat.last) {
      ch.open_slots = 0;
    } else {
      ch.open_slots += beat.kept;
    }
    if (counts) {
      counted_since_watch_ = true;
      return;
    }
    if (!counted_since_watch_) return;
    counted_since_watch_ = false;
    // Slots accepted and not taken, less the held one, all in one flit here
    const long placed = ch.in_packer - held_before;
    if (placed <= 0) return;
    watch_armed_ = true;
    watch_from_ = cycle + 1;
    watch_others_ = 0;
    watch_slots_ = static_cast<int>(placed);
    watch_started_++;
  }

  void take_flit(long cycle, bool window) {
    const int vc = top_->flit_vc_o;
    const int count = top_->flit_count_o;
    const uint32_t last = top_->flit_last_o;
    checks_.expect(vc < kVc, "flit format", "cycle %ld slot_vc %d", cycle, vc);
    checks_.expect(count >= 1 && count <= kFlitSlots, "flit format", "cycle %ld slot_count %d", cycle,
                   count);
    if (vc >= kVc || count < 1 || count > kFlitSlots) return;
    checks_.expect((last >> count) == 0, "flit format", "cycle %ld slot_last %x beyond count %d", cycle,
                   last, count);
    for (int k = count; k < kFlitSlots; k++) {
      for (int w = 0; w < kSlotWords; w++) {
        checks_.expect(get_bits(top_->flit_payload_o, k * 128 + 32 * w, 32) == 0, "flit format",
                       "cycle %ld unused slot %d not zero", cycle, k);
      }
    }
    if (mode_.check_order && cycle >= mode_.warmup && last_taken_vc_ >= 0) {
      checks_.expect(vc == (last_taken_vc_ + 1) % kVc, "flits granted round robin in channel order",
                     "cycle %ld channel %d after channel %d", cycle, vc, last_taken_vc_);
    }
    last_taken_vc_ = vc;
    if (watch_armed_ && vc != 0 && cycle >= watch_from_) watch_others_++;
    if (watch_armed_ && vc == 0) {
      checks_.expect(watch_others_ <= kVc, "null words do not hold back the open flit",
                     "cycle %ld channel 0 flit taken after %ld flits of other channels, at most %d allowed",
                     cycle, watch_others_, kVc);
      checks_.expect(count == watch_slots_, "null words do not hold back the open flit",
                     "cycle %ld channel 0 flit of %d slots, %d placed", cycle, count, watch_slots_);
      watch_worst_ = std::max(watch_worst_, watch_others_);
      watch_armed_ = false;
      watch_done_++;
    }
    Channel& ch = channels_[vc];
    ch.in_packer -= count;
    checks_.expect(ch.in_packer >= 0, "messages delivered intact and in order",
                   "cycle %ld vc %d more slots taken than accepted", cycle, vc);
    for (int k = 0; k < count; k++) {
      Slot slot;
      for (int w = 0; w < kSlotWords; w++) slot[w] = get_bits(top_->flit_payload_o, k * 128 + 32 * w, 32);
      ch.partial.push_back(slot);
      if ((last >> k) & 1) deliver(cycle, vc);
    }
    flit_line_.push_back(InFlight{cycle + mode_.flit_delay, vc, count});
    data_flits_++;
    if (window) {
      window_flits_++;
      window_slots_ += count;
    }
  }

  void deliver(long cycle, int vc) {
    Channel& ch = channels_[vc];
    if (ch.expected.empty()) {
      checks_.expect(false, "messages delivered intact and in order",
                     "cycle %ld vc %d unexpected message of %zu slots", cycle, vc, ch.partial.size());
    } else {
      const Message& msg = ch.expected.front();
      const bool same = msg.slots == ch.partial;
      checks_.expect(same, "messages delivered intact and in order",
                     "cycle %ld vc %d message %llu: %zu slots expected, %zu received%s", cycle, vc,
                     static_cast<unsigned long long>(msg.id), msg.slots.size(), ch.partial.size(),
                     same ? "" : " or contents differ");
      ch.expected.pop_front();
      delivered_++;
    }
    ch.partial.clear();
  }

  void apply_fresh(long cycle) {
    fresh_seen_++;
    after_fresh_ = true;
    for (int vc = 0; vc < kVc; vc++) {
      Channel& ch = channels_[vc];
      // Everything accepted so far and not delivered is lost, and the rest
      // of an open message is discarded at the port
      while (!ch.expected.empty() && ch.expected.front().touched) {
        ch.expected.pop_front();
        lost_++;
      }
      ch.partial.clear();
      if (ch.open_msg) ch.discarding = true;
      ch.open_msg = false;
      ch.open_slots = 0;
      ch.in_packer = 0;
      ch.sent = 0;
      ch.limit_valid = false;
    }
    flit_line_.clear();
    credit_line_.clear();
    (void)cycle;
  }

  bool all_delivered() const {
    for (const auto& ch : channels_) {
      if (!ch.expected.empty() || !ch.beats.empty() || ch.offering || ch.in_packer != 0) return false;
    }
    return true;
  }

  bool receive_idle() const {
    if (!flit_line_.empty()) return false;
    for (const auto& ch : channels_)
      if (ch.used != 0) return false;
    return true;
  }

  void final_checks() {
    for (int vc = 0; vc < kVc; vc++) {
      const Channel& ch = channels_[vc];
      checks_.expect(ch.partial.empty(), "messages delivered intact and in order",
                     "vc %d ends with %zu slots of an unfinished message", vc, ch.partial.size());
      // After a drain the credit offered must be the whole buffer again, less
      // the part of a credit unit not yet advertised
      const uint32_t avail = get_bits(top_->credit_avail_o, vc * 10, 10);
      const uint32_t limit = ((kRxSlots + ch.freed_total) & kAccMask) & ~3u;
      const uint32_t expected = (limit - ch.sent) & kAccMask;
      checks_.expect(ch.freed_total == ch.sent, "credit after drain",
                     "vc %d freed %u sent %u", vc, ch.freed_total, ch.sent);
      checks_.expect(avail == expected && avail + 3 >= static_cast<uint32_t>(kRxSlots),
                     "credit after drain", "vc %d avail %u expected %u", vc, avail, expected);
    }
  }

  void summary(long cycles) {
    long wraps = 0;
    for (const auto& ch : channels_) wraps += ch.total_sent / 1024;
    std::printf("  %ld cycles, %ld messages delivered, %ld lost to restarts, %ld data flits\n", cycles,
                delivered_, lost_, data_flits_);
    std::printf("  events: %ld empty, %ld long, %d restarts, %d resets, %ld credit stall cycles, %ld empty TLAST beats after a pause\n",
                empty_msgs_, long_msgs_, fresh_seen_, resets_seen_, stalls_, empty_end_taken_);
    std::printf("  1024-slot credit wraps over all channels: %ld\n", wraps);
    if (mode_.measure_fill) {
      const double fill = window_flits_ ? static_cast<double>(window_slots_) / (kFlitSlots * window_flits_) : 0.0;
      const long window = mode_.cycles - mode_.warmup;
      std::printf("  fill %.2f%% (target %.0f%%) over %ld flits, %ld of %ld flit slots without a flit\n",
                  100.0 * fill, 100.0 * kFillTarget, window_flits_, bubbles_, flit_slots_);
      std::printf("  carried %.2f slots a cycle against %.2f the flit slots allow, sources held off in %.1f%% of offered cycles\n",
                  static_cast<double>(window_slots_) / window,
                  static_cast<double>(kFlitSlots) * flit_slots_ / window,
                  window_offers_ ? 100.0 * window_held_ / window_offers_ : 0.0);
      checks_.require("payload fill at least 97%", window_flits_ > 0 && fill >= kFillTarget,
                      "fill " + std::to_string(100.0 * fill) + "%");
      checks_.require("no flit slot without a flit under backlog", bubbles_ == 0,
                      std::to_string(bubbles_) + " empty flit slots");
    }
    if (mode_.null_case) {
      std::printf("  null-word episodes %d, %d closed, worst %ld other flits before channel 0's\n",
                  watch_started_, watch_done_, watch_worst_);
      const int episodes = mode_.null_case == 2 ? 2 : 1;
      checks_.require("null words do not hold back the open flit",
                      watch_started_ == episodes && watch_done_ == episodes,
                      std::to_string(watch_done_) + " of " + std::to_string(watch_started_) +
                          " episodes closed, " + std::to_string(episodes) + " expected");
    }
    for (const auto& need : requirements_) {
      checks_.require(need.first, need.second(*this), "not exercised in this run");
    }
  }

 public:
  // Stimulus this run must have exercised, checked at the end
  std::vector<std::pair<std::string, bool (*)(const Bench&)>> requirements_;
  long empty_msgs_ = 0;
  long long_msgs_ = 0;
  long empty_end_taken_ = 0;
  long empty_end_beats_ = 0;
  long stalls_ = 0;
  int fresh_seen_ = 0;
  int resets_seen_ = 0;
  long first_cycle_offers_ = 0;
  long lost_ = 0;
  std::vector<Channel> channels_;

 private:
  Mode mode_;
  Rng rng_;
  std::unique_ptr<VerilatedContext> context_;
  std::unique_ptr<Vcll_packer_tb> top_;
  Checks checks_;
  std::deque<InFlight> flit_line_;
  std::deque<CreditMsg> credit_line_;
  std::vector<long> fresh_cycles_;
  std::vector<std::pair<long, long>> reset_windows_;
  long reset_ended_ = -1;
  long next_slot_ = 0;
  long slot_index_ = 0;
  int last_taken_vc_ = -1;
  int rotation_ = 0;
  bool after_fresh_ = false;
  long delivered_ = 0;
  long data_flits_ = 0;
  long window_flits_ = 0;
  long window_slots_ = 0;
  long bubbles_ = 0;
  long flit_slots_ = 0;
  long window_offers_ = 0;
  long window_held_ = 0;
  bool counted_since_watch_ = false;
  bool watch_armed_ = false;
  long watch_from_ = 0;
  long watch_others_ = 0;
  long watch_worst_ = 0;
  int watch_slots_ = 0;
  int watch_started_ = 0;
  int watch_done_ = 0;
};

Mode uniform_mode(const std::string& name, int low, int high) {
  Mode mode;
  mode.name = name;
  for (int vc = 0; vc < 8; vc++) {
    mode.len_min[vc] = low;
    mode.len_max[vc] = high;
  }
  return mode;
}

}  // namespace

int main(int argc, char** argv) {
  uint64_t seed = 1;
  std::vector<std::string> tests;
  for (int i = 1; i < argc; i++) {
    if (std::strncmp(argv[i], "+seed=", 6) == 0) {
      seed = std::strtoull(argv[i] + 6, nullptr, 10);
    } else if (argv[i][0] != '+') {
      tests.push_back(argv[i]);
    }
  }
  if (tests.empty()) {
    tests = {"random",  "fill_mix",       "fill_small",    "fill_half",        "fill_half_x4",
             "fill_x8", "fill_half_long", "startup_fresh", "arbitration_order",
             "null_after_message", "null_inside_message", "null_empty_messages"};
  }

  int passed = 0;
  int failed = 0;
  for (const auto& test : tests) {
    Mode mode;
    bool fill_test = false;
    if (test == "random") {
      // Gaps, null slots and beats, empty TLAST beats after pauses, empty and
      // over-long messages, partner restarts, flit intervals from x4 to x1
      mode = uniform_mode(test, 1, kMsgMaxSlots);
      mode.cycles = 60000;
      mode.interval_min = 2;
      mode.interval_max = 12;
      mode.dense = false;
      mode.p_gap = 0.3;
      mode.gap_max = 8;
      mode.p_null_beat = 0.05;
      mode.p_empty_end = 0.1;
      mode.p_empty_msg = 0.02;
      mode.p_long_msg = 0.03;
      mode.fresh_count = 3;
      mode.reset_count = 2;
    } else if (test == "fill_mix") {
      mode = uniform_mode(test, 1, kMsgMaxSlots);
      fill_test = true;
    } else if (test == "fill_small") {
      // Channel 0 brings one 16-byte message a cycle, the others 256 bytes
      mode = uniform_mode(test, kMsgMaxSlots, kMsgMaxSlots);
      mode.len_min[0] = 1;
      mode.len_max[0] = 1;
      fill_test = true;
    } else if (test == "fill_half") {
      mode = uniform_mode(test, 1, kMsgMaxSlots);
      mode.half_rate = true;
      fill_test = true;
    } else if (test == "fill_half_x4") {
      // Flit slots at the x4 line rate, 125 M flits/s on a 360 MHz core
      mode = uniform_mode(test, 1, kMsgMaxSlots);
      mode.half_rate = true;
      mode.line_rate = 2.88;
      mode.interval_max = 3;
      fill_test = true;
    } else if (test == "fill_x8") {
      // Flit slots at the x8 line rate, 250 M flits/s on a 360 MHz core, and
      // the partner's ports drain as fast as ours fill so credit does not bind
      mode = uniform_mode(test, 1, kMsgMaxSlots);
      mode.line_rate = 1.44;
      mode.interval_max = 2;
      mode.drain_min = 4;
      fill_test = true;
    } else if (test == "fill_half_long") {
      mode = uniform_mode(test, kMsgMaxSlots, kMsgMaxSlots);
      mode.half_rate = true;
      fill_test = true;
    } else if (test == "startup_fresh") {
      // Both ends start fresh, so the first training restarts the partner
      // before any word has been offered credit
      mode = uniform_mode(test, 1, kMsgMaxSlots);
      mode.dense = false;
      mode.p_gap = 0.2;
      mode.gap_max = 4;
      mode.fresh_at = 2;
    } else if (test == "arbitration_order") {
      // Flit slots far apart, so every channel has a full flit at each grant
      mode = uniform_mode(test, kMsgMaxSlots, kMsgMaxSlots);
      mode.interval_min = 8;
      mode.interval_max = 8;
      mode.check_order = true;
    } else if (test == "null_after_message" || test == "null_inside_message" ||
               test == "null_empty_messages") {
      // Channels 1 and up offer 256-byte messages in whole words in every
      // cycle, flit slots at the x4 line rate
      mode = uniform_mode(test, kMsgMaxSlots, kMsgMaxSlots);
      mode.null_case = test == "null_after_message" ? 1 : test == "null_inside_message" ? 2 : 3;
      mode.line_rate = 2.88;
      mode.interval_max = 3;
      mode.cycles = mode.warmup + 2 * kNullRun;
    } else {
      std::printf("unknown test %s\n", test.c_str());
      failed++;
      continue;
    }
    if (fill_test) {
      mode.cycles = 40000;
      mode.measure_fill = true;
    }
    Bench bench(mode, seed);
    if (test == "random") {
      bench.requirements_.push_back({"empty TLAST beats after a pause exercised",
                                     [](const Bench& b) { return b.empty_end_taken_ > 10; }});
      bench.requirements_.push_back({"empty and long messages exercised",
                                     [](const Bench& b) { return b.empty_msgs_ > 0 && b.long_msgs_ > 0; }});
      bench.requirements_.push_back({"core resets in mid-traffic with a word offered right after",
                                     [](const Bench& b) { return b.resets_seen_ == 2 && b.first_cycle_offers_ > 0; }});
      bench.requirements_.push_back({"partner restarts exercised",
                                     [](const Bench& b) { return b.fresh_seen_ == 3 && b.lost_ > 0; }});
    }
    if (test == "startup_fresh") {
      bench.requirements_.push_back({"restart before any traffic loses nothing",
                                     [](const Bench& b) { return b.fresh_seen_ == 1 && b.lost_ == 0; }});
    }
    // Channel 0 carries only the script in the null-word cases
    if (mode.null_case == 0) {
      bench.requirements_.push_back({"1024-slot credit wrap crossed on every channel", [](const Bench& b) {
                                       for (const auto& ch : b.channels_)
                                         if (ch.total_sent < 1024) return false;
                                       return true;
                                     }});
    }
    bench.run(passed, failed);
  }
  std::printf("%d passed, %d failed\n", passed, failed);
  return failed == 0 ? 0 : 1;
}

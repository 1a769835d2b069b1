// Two link ends trained against each other through a lane model with skew,
// lane reversal, PHY reset handshakes and lane loss

#include <algorithm>
#include <array>
#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <deque>
#include <memory>
#include <random>
#include <string>
#include <vector>

#include "Vcll_train_side_tb.h"
#include "verilated.h"

#ifndef MAX_LANES
#define MAX_LANES 4
#endif

namespace {

constexpr int kLanes = MAX_LANES;
constexpr int kWordsPerLane = 8;  // 32-bit words in a lane word
constexpr int kBeatWords = kWordsPerLane * kLanes;
constexpr int kBeatsPerFlit = 8 / kLanes;
constexpr int64_t kCorePs = 2778;
constexpr int64_t kLanePs = 4000;
constexpr int kChannelWords = 12;
constexpr int kTailCycles = 32;

enum State { kReset = 0, kDetect, kLock, kConfigure, kActive, kRetrain, kDown };
enum Event { kEvRetrain = 0, kEvDegrade, kEvLinkDown, kEvTrainFail, kEvLockLoss, kEvPartnerFresh };

struct Checks {
  int passed = 0;
  int failed = 0;
  void check(bool ok, const std::string& name, const std::string& detail = "") {
    std::printf("%s %s %s\n", ok ? "pass" : "FAIL", name.c_str(), detail.c_str());
    if (ok) {
      passed++;
    } else {
      failed++;
    }
  }
};

// Training word check as zlib.crc32 computes it, bitwise
uint32_t zlib_crc32(const uint8_t* bytes, int count) {
  uint32_t crc = 0xFFFFFFFFu;
  for (int i = 0; i < count; i++) {
    crc ^= bytes[i];
    for (int k = 0; k < 8; k++) crc = (crc & 1) ? (crc >> 1) ^ 0xEDB88320u : crc >> 1;
  }
  return ~crc;
}

constexpr uint64_t kTsSync = 0x1E78E1875A3CC3A5ull;
constexpr int kTsCheckBytes = 28;
constexpr uint32_t kTsStart = 3;

struct LaneWord {
  int64_t due;
  std::array<uint32_t, kWordsPerLane> data;
};

struct Phy {
  // Reset handshake and lock per lane, lane clock
  std::array<int, kLanes> count{};
  std::array<bool, kLanes> ack{};
  std::array<bool, kLanes> lock{};
  std::array<bool, kLanes> lost{};
  // Acknowledge withheld while set, and the request seen at the last edge
  std::array<bool, kLanes> hold_ack{};
  std::array<bool, kLanes> last_req{};
  // Lane cycles from a request to its acknowledge, and a time before which
  // an acknowledge does not fall
  int ack_delay = 5;
  int64_t ack_kept_until = 0;
};

// Receive check of one end: flit numbers increase, data matches the pattern
struct FlitCheck {
  std::vector<uint32_t> words;
  int beat = 0;
  bool have_last = false;
  uint32_t last = 0;
  int flits = 0;
  int bad_data = 0;
  int bad_order = 0;
  int gaps = 0;
  int restarts = 0;

  static uint32_t expect(uint32_t flit, uint32_t index) {
    return index == 0 ? flit : (flit * 0x9E3779B1u) ^ (index * 0x85EBCA6Bu);
  }

  int dropped = 0;
  // Set at a core reset of the sender, whose numbers then start again at a
  // flit that need not be 0 when the first ones were lost in training
  bool restart_allowed = false;

  void beat_in(const uint32_t* data, bool first, bool last_beat, bool bad) {
    if (first) {
      words.clear();
      beat = 0;
    }
    for (int j = 0; j < kBeatWords; j++) words.push_back(data[j]);
    beat++;
    if (!last_beat) return;
    // Training words from a partner that is retraining make a bad flit, which
    // the decode section drops
    if (bad) {
      dropped++;
      return;
    }
    if (beat != kBeatsPerFlit) {
      bad_data++;
      return;
    }
    uint32_t n = words[0];
    for (uint32_t j = 1; j < words.size(); j++) {
      if (words[j] != expect(n, j)) {
        bad_data++;
        break;
      }
    }
    if (have_last) {
      if (restart_allowed && n <= last) {
        restarts++;
        restart_allowed = false;
      } else if (n == 0 && last != 0) {
        restarts++;
      } else if (n <= last) {
        bad_order++;
      } else if (n != last + 1) {
        gaps++;
      }
    }
    have_last = true;
    last = n;
    flits++;
  }
};

class Bench {
 public:
  explicit Bench(uint32_t seed) : rng_(seed) {
    ctx_ = std::make_unique<VerilatedContext>();
    ctx_->randReset(2);
    ctx_->randSeed(int(seed));
    end_[0] = std::make_unique<Vcll_train_side_tb>(ctx_.get(), "a");
    end_[1] = std::make_unique<Vcll_train_side_tb>(ctx_.get(), "b");
    for (int s = 0; s < 2; s++) {
      core_phase_[s] = int64_t(rng_() % kCorePs);
      lane_phase_[s] = int64_t(rng_() % kLanePs);
    }
    for (int i = 0; i < kLanes; i++) cross_[i] = i;
    for (int i = 0; i < kLanes; i++) skew_[0][i] = skew_[1][i] = 0;
  }

  Vcll_train_side_tb& end(int s) { return *end_[s]; }

  void set_cross_reversed() {
    for (int i = 0; i < kLanes; i++) cross_[i] = kLanes - 1 - i;
  }

  void set_random_skew() {
    for (int d = 0; d < 2; d++) {
      for (int i = 0; i < kLanes; i++) skew_[d][i] = int(rng_() % 17);
    }
  }

  void reset(int s, bool core, bool lane) {
    if (core) core_rst_[s] = true;
    if (lane) lane_rst_[s] = true;
  }

  void release(int s) {
    core_rst_[s] = false;
    lane_rst_[s] = false;
  }

  // Reset pulse of end s from the first edge of that end at or after start,
  // released at its first edge at least width later
  void pulse(int s, int64_t start, int64_t width, bool core, bool lane) {
    pulse_[s] = Pulse{start, width, 0, core, lane, true, false};
  }

  bool pulse_done(int s) const { return !pulse_[s].armed; }

  int64_t now() const { return now_; }

  // Lane loss in the direction from end s on its transmit lane
  void lose_lane(int s, int lane) { phy_[1 - s].lost[cross_[lane]] = true; }
  void restore_lane(int s, int lane) { phy_[1 - s].lost[cross_[lane]] = false; }

  // End s's PHY lane withholds its reset acknowledge while on is set
  void hold_ack(int s, int lane, bool on) { phy_[s].hold_ack[lane] = on; }

  void set_ack_delay(int s, int cycles) { phy_[s].ack_delay = cycles; }
  void keep_ack_until(int s, int64_t time) { phy_[s].ack_kept_until = time; }
  bool any_ack(int s) const {
    for (bool a : phy_[s].ack) {
      if (a) return true;
    }
    return false;
  }

  // Words towards end s are lost on every lane while lock and signal stay up
  void mute(int s, bool on) { mute_[s] = on; }

  // TS_START words towards end s arrive with a wrong check
  void spoil_start(int s, bool on) { spoil_start_[s] = on; }

  // Valid low for a number of lane cycles of the receiving end on transmit
  // lane `lane` of end s, with lock and signal detect up. Held words arrive
  // late, dropped words never.
  void stall_lane(int s, int lane, int cycles, bool drop) {
    stall_left_[1 - s][cross_[lane]] = cycles;
    stall_drop_[1 - s][cross_[lane]] = drop;
  }

  void init() {
    for (int s = 0; s < 2; s++) {
      auto& e = end(s);
      e.clk_i = 0;
      e.lane_clk_i = 0;
      e.rst_ni = 1;
      e.lane_rst_ni = 1;
      e.eval();
      // A falling reset edge starts every asynchronous reset from random state
      e.rst_ni = 0;
      e.lane_rst_ni = 0;
      e.link_enable_i = 0;
      e.lane_disable_i = 0;
      e.train_timeout_i = 20000;
      e.retrain_req_i = 0;
      e.retrain_bad_flits_i = 4;
      e.phy_rx_valid_i = 0;
      e.phy_lock_i = 0;
      e.phy_sig_det_i = 0;
      e.phy_rst_ack_i = 0;
      e.eval();
      core_rst_[s] = true;
      lane_rst_[s] = true;
    }
  }

  // Runs for a number of core cycles of end A
  void run(int64_t cycles) {
    const int64_t stop = now_ + cycles * kCorePs;
    while (now_ < stop) step();
  }

  template <typename F>
  bool run_until(int64_t cycles, F done) {
    const int64_t stop = now_ + cycles * kCorePs;
    while (now_ < stop) {
      step();
      if (done()) return true;
    }
    return false;
  }

  std::array<FlitCheck, 2> rx;
  std::array<std::array<int, 6>, 2> events{};
  std::array<int, 2> partner_fresh{};
  std::array<int64_t, 2> lane_cycles{};
  std::array<int64_t, 2> lane0_valid{};
  std::array<int, 2> ts_words{};
  // Reset requests at the PHY port that fall before their acknowledge, or
  // rise while the acknowledge of the last one is still high. Edges during
  // a reset of the end and for 8 lane cycles after it are not judged.
  std::array<int, 2> req_withdrawn{};
  std::array<int, 2> req_early{};
  // Requests that rise at the port while the acknowledge is high, judged at
  // every lane edge, and acknowledges given, per lane
  std::array<int, 2> req_early_any{};
  std::array<std::array<int, kLanes>, 2> acks_given{};
  std::array<int, 2> ts_bad_check{};
  std::array<bool, 2> down{};
  // Words sent in the first lane cycles after a training step ends in
  // retrain or in down, one entry for each time
  struct Tail {
    int state;
    int words;
  };
  std::array<std::vector<Tail>, 2> tails;
  std::array<int, 2> tail_left{};
  std::array<int, 2> last_state{};

 private:
  void step() {
    // Next clock edge over the four clocks
    int64_t next = INT64_MAX;
    for (int s = 0; s < 2; s++) {
      next = std::min(next, next_edge(core_phase_[s], kCorePs / 2));
      next = std::min(next, next_edge(lane_phase_[s], kLanePs / 2));
    }
    now_ = next;
    for (int s = 0; s < 2; s++) {
      auto& e = end(s);
      bool core_edge = on_edge(core_phase_[s], kCorePs / 2);
      bool lane_edge = on_edge(lane_phase_[s], kLanePs / 2);
      if (!core_edge && !lane_edge) continue;
      bool core_rise = core_edge && !e.clk_i;
      bool lane_rise = lane_edge && !e.lane_clk_i;
      if (lane_rise) lane_inputs(s);
      if (core_edge) e.clk_i = !e.clk_i;
      if (lane_edge) e.lane_clk_i = !e.lane_clk_i;
      auto& p = pulse_[s];
      if (p.armed && !p.on && now_ >= p.start) {
        p.on = true;
        p.stop = now_ + p.width;
        if (p.core) core_rst_[s] = true;
        if (p.lane) lane_rst_[s] = true;
      } else if (p.on && now_ >= p.stop) {
        p.on = false;
        p.armed = false;
        if (p.core) core_rst_[s] = false;
        if (p.lane) lane_rst_[s] = false;
      }
      e.rst_ni = !core_rst_[s];
      e.lane_rst_ni = !lane_rst_[s];
      e.eval();
      if (lane_rise) lane_outputs(s);
      if (core_rise) core_outputs(s);
    }
  }

  int64_t next_edge(int64_t phase, int64_t half) const {
    int64_t k = (now_ - phase) / half + 1;
    return phase + k * half;
  }

  bool on_edge(int64_t phase, int64_t half) const { return now_ >= phase && (now_ - phase) % half == 0; }

  void lane_inputs(int s) {
    auto& e = end(s);
    auto& phy = phy_[s];
    uint32_t valid = 0;
    for (int j = 0; j < kLanes; j++) {
      auto& q = channel_[s][j];
      const bool stalled = stall_left_[s][j] > 0;
      if (stalled) {
        stall_left_[s][j]--;
        if (!stall_drop_[s][j]) continue;
      }
      if (!q.empty() && q.front().due <= now_) {
        if (!phy.lost[j] && !mute_[s] && !stalled) {
          valid |= 1u << j;
          for (int w = 0; w < kWordsPerLane; w++) e.phy_rx_data_i[j * kWordsPerLane + w] = q.front().data[w];
        }
        q.pop_front();
      }
    }
    e.phy_rx_valid_i = valid;

    // PHY reset handshake: acknowledge after 5 cycles, lock 10 cycles after release
    uint32_t req = e.phy_rst_req_o;
    uint32_t ack = 0;
    uint32_t lock = 0;
    uint32_t sig = 0;
    if (core_rst_[s] || lane_rst_[s]) {
      reset_quiet_[s] = 8;
    } else if (reset_quiet_[s] > 0) {
      reset_quiet_[s]--;
    }
    for (int j = 0; j < kLanes; j++) {
      bool r = (req >> j) & 1;
      if (reset_quiet_[s] == 0) {
        if (phy.last_req[j] && !r && !phy.ack[j]) req_withdrawn[s]++;
        if (!phy.last_req[j] && r && phy.ack[j]) req_early[s]++;
      }
      if (!phy.last_req[j] && r && phy.ack[j]) req_early_any[s]++;
      phy.last_req[j] = r;
      if (r && !phy.ack[j]) {
        phy.lock[j] = false;
        if (!phy.hold_ack[j] && ++phy.count[j] >= phy.ack_delay) {
          phy.ack[j] = true;
          phy.count[j] = 0;
          acks_given[s][j]++;
        }
      } else if (!r && phy.ack[j] && now_ < phy.ack_kept_until) {
        phy.count[j] = 0;
      } else if (!r && phy.ack[j]) {
        if (++phy.count[j] >= 3) {
          phy.ack[j] = false;
          phy.count[j] = 0;
        }
      } else if (!r && !phy.lock[j]) {
        if (++phy.count[j] >= 10) {
          phy.lock[j] = true;
          phy.count[j] = 0;
        }
      }
      ack |= uint32_t(phy.ack[j]) << j;
      lock |= uint32_t(phy.lock[j] && !phy.lost[j]) << j;
      sig |= uint32_t(!phy.lost[j]) << j;
    }
    e.phy_rst_ack_i = ack;
    e.phy_lock_i = lock;
    e.phy_sig_det_i = sig;
  }

  void lane_outputs(int s) {
    auto& e = end(s);
    uint32_t valid = e.phy_tx_valid_o;
    lane_cycles[s]++;
    if (tail_left[s] > 0) {
      tail_left[s]--;
      tails[s].back().words += __builtin_popcount(valid);
    }
    if (valid & 1) lane0_valid[s]++;
    for (int i = 0; i < kLanes; i++) {
      if (!((valid >> i) & 1)) continue;
      LaneWord w{};
      w.due = now_ + (kChannelWords + skew_[s][i]) * kLanePs;
      for (int k = 0; k < kWordsPerLane; k++) w.data[k] = e.phy_tx_data_o[i * kWordsPerLane + k];
      if ((uint64_t(w.data[1]) << 32 | w.data[0]) == kTsSync) {
        uint8_t bytes[kTsCheckBytes];
        for (int b = 0; b < kTsCheckBytes; b++) bytes[b] = uint8_t(w.data[b / 4] >> (8 * (b % 4)));
        ts_words[s]++;
        if (w.data[7] != zlib_crc32(bytes, kTsCheckBytes)) ts_bad_check[s]++;
        if (spoil_start_[1 - s] && (w.data[2] & 0xFF) == kTsStart) w.data[7] ^= 1;
      }
      channel_[1 - s][cross_[i]].push_back(w);
    }
  }

  void core_outputs(int s) {
    auto& e = end(s);
    if (e.rx_beat_valid_o) rx[s].beat_in(&e.rx_beat_data_o[0], e.rx_beat_first_o, e.rx_beat_last_o, e.rx_beat_bad_o);
    for (int k = 0; k < 6; k++) {
      if ((e.events_o >> k) & 1) events[s][k]++;
    }
    if (e.partner_fresh_o) partner_fresh[s]++;
    const int state = e.state_o;
    if ((state == kRetrain || state == kDown) && (last_state[s] == kLock || last_state[s] == kConfigure)) {
      tails[s].push_back(Tail{state, 0});
      tail_left[s] = kTailCycles;
    }
    if (state == kDown) down[s] = true;
    last_state[s] = state;
  }

  std::mt19937 rng_;
  std::unique_ptr<VerilatedContext> ctx_;
  std::array<std::unique_ptr<Vcll_train_side_tb>, 2> end_;
  std::array<int64_t, 2> core_phase_{};
  std::array<int64_t, 2> lane_phase_{};
  struct Pulse {
    int64_t start = 0;
    int64_t width = 0;
    int64_t stop = 0;
    bool core = false;
    bool lane = false;
    bool armed = false;
    bool on = false;
  };
  std::array<Pulse, 2> pulse_{};
  std::array<bool, 2> core_rst_{};
  std::array<bool, 2> lane_rst_{};
  std::array<int, kLanes> cross_{};
  std::array<std::array<int, kLanes>, 2> skew_{};
  std::array<Phy, 2> phy_{};
  std::array<bool, 2> mute_{};
  std::array<bool, 2> spoil_start_{};
  std::array<int, 2> reset_quiet_{};
  std::array<std::array<int, kLanes>, 2> stall_left_{};
  std::array<std::array<bool, kLanes>, 2> stall_drop_{};
  std::array<std::array<std::deque<LaneWord>, kLanes>, 2> channel_{};
  int64_t now_ = 0;
};

bool both_active(Bench& b) { return b.end(0).state_o == kActive && b.end(1).state_o == kActive; }

// Events are counted from the bench's output bits, in the struct's order
int event_bit(Event e) { return 5 - int(e); }

void scenario(uint32_t seed, bool reversed, bool skewed, Checks& checks) {
  const std::string tag = std::string(reversed ? "reversed" : "straight") + (skewed ? " skewed" : "") + ":";
  Bench b(seed);
  if (reversed) b.set_cross_reversed();
  if (skewed) b.set_random_skew();
  b.init();
  b.run(20);
  b.release(0);
  b.release(1);
  b.run(20);
  b.end(0).link_enable_i = 1;
  b.end(1).link_enable_i = 1;

  bool trained = b.run_until(40000, [&] { return both_active(b); });
  checks.check(trained, tag + " both ends reach active");
  if (!trained) return;
  checks.check(b.end(0).width_log2_o == b.end(1).width_log2_o && (1 << b.end(0).width_log2_o) == kLanes,
               tag + " full width", "x" + std::to_string(1 << b.end(0).width_log2_o));
  checks.check(b.end(0).reversed_o == reversed && b.end(1).reversed_o == reversed, tag + " reversal seen");
  checks.check(b.partner_fresh[0] == 1 && b.partner_fresh[1] == 1, tag + " fresh handshake at first training");
  for (int s = 0; s < 2; s++) {
    const std::string end_name(1, char('A' + s));
    checks.check(b.ts_words[s] > 0 && b.ts_bad_check[s] == 0,
                 tag + " training words from end " + end_name + " carry the CRC-32 of bytes 0 to 27",
                 std::to_string(b.ts_words[s]) + " words, " + std::to_string(b.ts_bad_check[s]) + " wrong");
  }

  // Traffic at full width
  b.run(600);
  int64_t cycles0 = b.lane_cycles[0];
  int64_t valid0 = b.lane0_valid[0];
  b.run(3000);
  double busy = double(b.lane0_valid[0] - valid0) / double(b.lane_cycles[0] - cycles0);
  checks.check(busy > 0.999, tag + " transmit lane never idle under backlog",
               std::to_string(busy * 100.0) + "% busy");
  for (int s = 0; s < 2; s++) {
    auto& r = b.rx[s];
    checks.check(r.flits > 300 && r.bad_data == 0 && r.bad_order == 0 && r.gaps == 0,
                 tag + " flits intact and in order at end " + std::string(1, char('A' + s)),
                 std::to_string(r.flits) + " flits, " + std::to_string(r.bad_data) + " bad, " +
                     std::to_string(r.gaps) + " gaps");
  }

  // Lane loss from A to B on lane 1: retrain and degrade
  b.lose_lane(0, 1);
  bool retrained = b.run_until(60000, [&] {
    return both_active(b) && b.events[1][event_bit(kEvRetrain)] > 0 && b.events[0][event_bit(kEvRetrain)] > 0;
  });
  checks.check(retrained, tag + " retrain after lane loss reaches active");
  if (retrained) {
    checks.check((1 << b.end(0).width_log2_o) == kLanes / 2 && b.end(0).width_log2_o == b.end(1).width_log2_o,
                 tag + " degraded one step", "x" + std::to_string(1 << b.end(0).width_log2_o));
    checks.check(b.events[0][event_bit(kEvDegrade)] == 1 && b.events[1][event_bit(kEvDegrade)] == 1,
                 tag + " degrade event at both ends");
    checks.check(b.events[1][event_bit(kEvLockLoss)] == 1, tag + " lock loss seen at the receiving end");
    int before[2] = {b.rx[0].flits, b.rx[1].flits};
    b.run(600);
    int64_t cycles = b.lane_cycles[0];
    int64_t valid = b.lane0_valid[0];
    b.run(3000);
    double narrow_busy = double(b.lane0_valid[0] - valid) / double(b.lane_cycles[0] - cycles);
    checks.check(narrow_busy > 0.999, tag + " transmit lane never idle after degrade",
                 std::to_string(narrow_busy * 100.0) + "% busy");
    for (int s = 0; s < 2; s++) {
      auto& r = b.rx[s];
      checks.check(r.flits > before[s] + 100 && r.bad_data == 0 && r.bad_order == 0,
                   tag + " flits after degrade at end " + std::string(1, char('A' + s)),
                   std::to_string(r.flits - before[s]) + " flits, " + std::to_string(r.bad_data) + " bad, " +
                       std::to_string(r.bad_order) + " out of order");
    }
  }

  // Core reset of end A alone: A trains fresh, B restarts for it
  int fresh_before = b.partner_fresh[1];
  b.reset(0, true, false);
  b.run(30);
  b.release(0);
  bool after_reset = b.run_until(80000, [&] { return both_active(b) && b.partner_fresh[1] > fresh_before; });
  checks.check(after_reset, tag + " core reset of one end retrains with partner_fresh at the other");
  if (after_reset) {
    int before = b.rx[1].flits;
    b.run(3000);
    auto& r = b.rx[1];
    checks.check(r.flits > before + 100 && r.bad_data == 0 && r.restarts >= 1,
                 tag + " flits from the reset end restart at 0", std::to_string(r.restarts) + " restarts");
  }

  // Lane domain reset of end B alone: both retrain, nobody restarts fresh
  int retrains = b.events[1][event_bit(kEvRetrain)];
  int fresh_counts[2] = {b.partner_fresh[0], b.partner_fresh[1]};
  b.reset(1, false, true);
  b.run(30);
  b.release(1);
  bool after_lane_reset = b.run_until(80000, [&] {
    return both_active(b) && b.events[1][event_bit(kEvRetrain)] > retrains;
  });
  checks.check(after_lane_reset, tag + " lane reset of one end retrains");
  if (after_lane_reset) {
    checks.check(b.partner_fresh[0] == fresh_counts[0] && b.partner_fresh[1] == fresh_counts[1],
                 tag + " no fresh restart after a lane reset");
    int before[2] = {b.rx[0].flits, b.rx[1].flits};
    b.run(3000);
    for (int s = 0; s < 2; s++) {
      auto& r = b.rx[s];
      checks.check(r.flits > before[s] + 100 && r.bad_data == 0 && r.bad_order == 0,
                   tag + " flits after the lane reset at end " + std::string(1, char('A' + s)),
                   std::to_string(r.flits - before[s]) + " flits");
    }
  }
}

// End A hears nothing in configure, so its configure step times out at full
// width and raises the training failure event. The link must come up one
// width narrower, not go down.
void configure_timeout(uint32_t seed, Checks& checks) {
  const std::string tag = "configure timeout:";
  Bench b(seed);
  b.init();
  b.run(20);
  b.release(0);
  b.release(1);
  b.run(20);
  b.end(0).link_enable_i = 1;
  b.end(1).link_enable_i = 1;

  bool configuring = b.run_until(40000, [&] { return b.end(0).state_o == kConfigure; });
  checks.check(configuring, tag + " end A reaches configure");
  if (!configuring) return;
  b.mute(0, true);
  bool left = b.run_until(60000, [&] { return b.end(0).state_o != kConfigure; });
  b.mute(0, false);
  checks.check(left && b.end(0).state_o == kRetrain, tag + " end A retrains after the timeout",
               "state " + std::to_string(b.end(0).state_o));

  bool trained = b.run_until(120000, [&] { return both_active(b); });
  checks.check(trained, tag + " both ends reach active");
  checks.check(b.events[0][event_bit(kEvLinkDown)] == 0 && b.events[1][event_bit(kEvLinkDown)] == 0,
               tag + " no link down");
  checks.check(b.events[0][event_bit(kEvTrainFail)] >= 1, tag + " training failure event for the failed step",
               std::to_string(b.events[0][event_bit(kEvTrainFail)]));
  if (!trained) return;
  const int narrow = kLanes > 1 ? kLanes / 2 : 1;
  checks.check((1 << b.end(0).width_log2_o) == narrow && b.end(0).width_log2_o == b.end(1).width_log2_o,
               tag + " one width narrower", "x" + std::to_string(1 << b.end(0).width_log2_o));
  int before[2] = {b.rx[0].flits, b.rx[1].flits};
  b.run(3000);
  for (int s = 0; s < 2; s++) {
    auto& r = b.rx[s];
    checks.check(r.flits > before[s] + 100 && r.bad_data == 0 && r.bad_order == 0,
                 tag + " flits at end " + std::string(1, char('A' + s)),
                 std::to_string(r.flits - before[s]) + " flits");
  }
}

// End B is held in lock by a muted channel while end A reaches configure, so
// A's configure step times out alone and A comes back with a lower cap while
// B is still in configure with the width it chose from A's first TS_CONFIG.
// B must follow A's latest width byte, so the link comes up one width
// narrower. End B's timeout is the same as A's, or twice it.
void configure_race(uint32_t seed, uint32_t timeout_b, Checks& checks) {
  const std::string tag = "configure race, B timeout " + std::to_string(timeout_b) + ":";
  Bench b(seed);
  b.init();
  b.end(1).train_timeout_i = timeout_b;
  b.run(20);
  b.release(0);
  b.release(1);
  b.run(20);
  b.end(0).link_enable_i = 1;
  b.end(1).link_enable_i = 1;

  bool locking = b.run_until(40000, [&] { return b.end(1).state_o == kLock; });
  checks.check(locking, tag + " end B reaches lock");
  if (!locking) return;
  b.mute(1, true);
  bool configuring = b.run_until(40000, [&] { return b.end(0).state_o == kConfigure; });
  checks.check(configuring, tag + " end A reaches configure first");
  if (!configuring) return;
  b.mute(0, true);
  b.run(3000);
  b.mute(1, false);
  bool b_configuring = b.run_until(10000, [&] { return b.end(1).state_o == kConfigure; });
  checks.check(b_configuring, tag + " end B reaches configure later");
  bool left = b.run_until(60000, [&] { return b.end(0).state_o != kConfigure; });
  b.mute(0, false);
  checks.check(left && b.end(0).state_o == kRetrain && b.end(1).state_o == kConfigure,
               tag + " end A times out alone",
               "states " + std::to_string(b.end(0).state_o) + " " + std::to_string(b.end(1).state_o));

  bool trained = b.run_until(200000, [&] { return both_active(b); });
  checks.check(trained, tag + " both ends reach active",
               "states " + std::to_string(b.end(0).state_o) + " " + std::to_string(b.end(1).state_o));
  checks.check(b.events[0][event_bit(kEvLinkDown)] == 0 && b.events[1][event_bit(kEvLinkDown)] == 0,
               tag + " no link down");
  checks.check(b.events[0][event_bit(kEvTrainFail)] == 1 && b.events[1][event_bit(kEvTrainFail)] == 0,
               tag + " one training failure, at end A only",
               std::to_string(b.events[0][event_bit(kEvTrainFail)]) + " and " +
                   std::to_string(b.events[1][event_bit(kEvTrainFail)]));
  if (!trained) return;
  const int narrow = kLanes > 1 ? kLanes / 2 : 1;
  checks.check((1 << b.end(0).width_log2_o) == narrow && b.end(0).width_log2_o == b.end(1).width_log2_o,
               tag + " one width narrower", "x" + std::to_string(1 << b.end(0).width_log2_o) + " and x" +
                   std::to_string(1 << b.end(1).width_log2_o));
  int before[2] = {b.rx[0].flits, b.rx[1].flits};
  b.run(3000);
  for (int s = 0; s < 2; s++) {
    auto& r = b.rx[s];
    checks.check(r.flits > before[s] + 100 && r.bad_data == 0 && r.bad_order == 0,
                 tag + " flits at end " + std::string(1, char('A' + s)),
                 std::to_string(r.flits - before[s]) + " flits");
  }
}

// End B chooses its width and lane maps from A's first TS_CONFIG while A is
// muted, and A then times out and comes back through lock with one more
// receive lane lost (at MAX_LANES 2 the lost lane moves instead), or with
// lane 0 failed both ways, so that B's receive lane 0 goes down as well. A's mask
// differs but its width byte equals B's choice, so B must see A's TS_LOCK,
// drop its choice and choose again from A's new TS_CONFIG. B enters configure
// 6000 cycles after A, so with a normal timeout B's step outlasts A's retrain.
// With B's timeout at zero nothing else can get the link out, and with a
// normal timeout the link must pass flits before B's timeout could play a part.
void configure_mask(uint32_t seed, uint32_t timeout_b, bool both_ways, Checks& checks) {
  const std::string tag = std::string("configure mask") + (both_ways ? ", lane 0 failed both ways" : "") +
                          ", B timeout " + std::to_string(timeout_b) + ":";
  const int first_lost = kLanes - 1;
  const int width = kLanes / 2;
  Bench b(seed);
  b.init();
  b.end(1).train_timeout_i = timeout_b;
  b.lose_lane(1, first_lost);
  b.run(20);
  b.release(0);
  b.release(1);
  b.run(20);
  b.end(0).link_enable_i = 1;
  b.end(1).link_enable_i = 1;

  bool locking = b.run_until(40000, [&] { return b.end(1).state_o == kLock; });
  checks.check(locking, tag + " end B reaches lock");
  if (!locking) return;
  b.mute(1, true);
  bool configuring = b.run_until(40000, [&] { return b.end(0).state_o == kConfigure; });
  checks.check(configuring, tag + " end A reaches configure first");
  if (!configuring) return;
  b.mute(0, true);
  b.run(6000);
  b.mute(1, false);
  bool b_configuring = b.run_until(10000, [&] { return b.end(1).state_o == kConfigure; });
  b.run(1000);
  checks.check(b_configuring && b.end(1).state_o == kConfigure && (1 << b.end(1).width_log2_o) == width,
               tag + " end B has chosen x" + std::to_string(width) + " and waits in configure",
               "state " + std::to_string(b.end(1).state_o) + ", x" + std::to_string(1 << b.end(1).width_log2_o));

  // A's timeout lowers its cap to B's width, and its new mask lacks lane 0
  bool left = b.run_until(60000, [&] { return b.end(0).state_o != kConfigure; });
  b.lose_lane(1, 0);
  if (both_ways) b.lose_lane(0, 0);
  if (kLanes == 2) b.restore_lane(1, first_lost);
  b.mute(0, false);
  checks.check(left && b.end(0).state_o == kRetrain && b.end(1).state_o == kConfigure,
               tag + " end A times out alone",
               "states " + std::to_string(b.end(0).state_o) + " " + std::to_string(b.end(1).state_o));

  const int before[2] = {b.rx[0].flits, b.rx[1].flits};
  bool flowing = b.run_until(20000, [&] {
    return both_active(b) && b.rx[0].flits > before[0] + 20 && b.rx[1].flits > before[1] + 20;
  });
  checks.check(flowing, tag + " flits pass both ways within 20000 cycles of A's return",
               "states " + std::to_string(b.end(0).state_o) + " " + std::to_string(b.end(1).state_o) + ", " +
                   std::to_string(b.rx[0].flits - before[0]) + " and " + std::to_string(b.rx[1].flits - before[1]) +
                   " flits");
  checks.check(b.events[0][event_bit(kEvLinkDown)] == 0 && b.events[1][event_bit(kEvLinkDown)] == 0,
               tag + " no link down");
  checks.check(b.events[0][event_bit(kEvTrainFail)] == 1 && b.events[1][event_bit(kEvTrainFail)] == 0,
               tag + " one training failure, at end A only",
               std::to_string(b.events[0][event_bit(kEvTrainFail)]) + " and " +
                   std::to_string(b.events[1][event_bit(kEvTrainFail)]));
  // B took A's TS_CONFIG with fresh before its restart, and A returns with
  // fresh clear, so B must still restart for a fresh partner
  checks.check(b.partner_fresh[0] == 1 && b.partner_fresh[1] == 1, tag + " partner_fresh once at each end",
               std::to_string(b.partner_fresh[0]) + " and " + std::to_string(b.partner_fresh[1]));
  std::printf("INFO %s retrain events %d at end A and %d at end B\n", tag.c_str(),
              b.events[0][event_bit(kEvRetrain)], b.events[1][event_bit(kEvRetrain)]);
  if (!flowing) return;
  checks.check((1 << b.end(0).width_log2_o) == width && b.end(0).width_log2_o == b.end(1).width_log2_o,
               tag + " both ends at x" + std::to_string(width),
               "x" + std::to_string(1 << b.end(0).width_log2_o) + " and x" +
                   std::to_string(1 << b.end(1).width_log2_o));
  const int settled[2] = {b.rx[0].flits, b.rx[1].flits};
  b.run(3000);
  for (int s = 0; s < 2; s++) {
    auto& r = b.rx[s];
    checks.check(r.flits > settled[s] + 100 && r.bad_data == 0 && r.bad_order == 0,
                 tag + " flits intact and in order at end " + std::string(1, char('A' + s)),
                 std::to_string(r.flits - settled[s]) + " flits, " + std::to_string(r.bad_data) + " bad, " +
                     std::to_string(r.bad_order) + " out of order");
  }
}

// Every TS_START word towards B is spoiled, so B goes active without finding
// A's marker and then sees A's flits, while A frames B's flits. With both
// timeouts at zero only the missing training words can tell B. Once B has
// retrained the markers get through.
void marker_lost(uint32_t seed, Checks& checks) {
  const std::string tag = "marker lost, timeouts 0:";
  Bench b(seed);
  b.init();
  b.end(0).train_timeout_i = 0;
  b.end(1).train_timeout_i = 0;
  b.spoil_start(1, true);
  b.run(20);
  b.release(0);
  b.release(1);
  b.run(20);
  b.end(0).link_enable_i = 1;
  b.end(1).link_enable_i = 1;

  bool active = b.run_until(40000, [&] { return both_active(b); });
  checks.check(active, tag + " both ends reach active");
  if (!active) return;
  bool retrained = b.run_until(20000, [&] { return b.events[1][event_bit(kEvRetrain)] > 0; });
  b.spoil_start(1, false);
  checks.check(retrained && b.rx[1].flits == 0, tag + " end B retrains without having framed a flit",
               std::to_string(b.rx[1].flits) + " flits at B");
  bool flowing = b.run_until(20000, [&] { return both_active(b) && b.rx[1].flits > 20; });
  checks.check(flowing, tag + " flits reach B after the retrain",
               "states " + std::to_string(b.end(0).state_o) + " " + std::to_string(b.end(1).state_o));
  checks.check(b.events[0][event_bit(kEvTrainFail)] == 0 && b.events[1][event_bit(kEvTrainFail)] == 0,
               tag + " no training failure");
  if (!flowing) return;
  const int before[2] = {b.rx[0].flits, b.rx[1].flits};
  b.run(3000);
  for (int s = 0; s < 2; s++) {
    auto& r = b.rx[s];
    checks.check(r.flits > before[s] + 100 && r.bad_data == 0 && r.bad_order == 0,
                 tag + " flits intact and in order at end " + std::string(1, char('A' + s)),
                 std::to_string(r.flits - before[s]) + " flits, " + std::to_string(r.bad_data) + " bad");
  }
}

// End B's lane domain is reset while B waits in configure, which empties its
// lane FIFOs under the aligner's deskew. B must go through retrain without a
// training failure, and the link must come up at full width with both
// timeouts at zero.
void configure_lane_reset(uint32_t seed, Checks& checks) {
  const std::string tag = "lane reset in configure, timeouts 0:";
  Bench b(seed);
  b.set_random_skew();
  b.init();
  b.end(0).train_timeout_i = 0;
  b.end(1).train_timeout_i = 0;
  b.run(20);
  b.release(0);
  b.release(1);
  b.run(20);
  b.end(0).link_enable_i = 1;
  b.end(1).link_enable_i = 1;

  bool locking = b.run_until(40000, [&] { return b.end(1).state_o == kLock; });
  checks.check(locking, tag + " end B reaches lock");
  if (!locking) return;
  b.mute(0, true);
  bool configuring = b.run_until(40000, [&] { return b.end(1).state_o == kConfigure; });
  checks.check(configuring, tag + " end B reaches configure while A hears nothing");
  if (!configuring) return;
  b.run(200);
  b.reset(1, false, true);
  bool retrain = b.run_until(100, [&] { return b.end(1).state_o == kRetrain; });
  b.run(30);
  b.release(1);
  b.mute(0, false);
  checks.check(retrain, tag + " end B leaves configure through retrain");

  bool flowing = b.run_until(40000, [&] { return both_active(b) && b.rx[0].flits > 20 && b.rx[1].flits > 20; });
  checks.check(flowing, tag + " flits pass both ways",
               "states " + std::to_string(b.end(0).state_o) + " " + std::to_string(b.end(1).state_o));
  checks.check(b.events[0][event_bit(kEvTrainFail)] == 0 && b.events[1][event_bit(kEvTrainFail)] == 0,
               tag + " no training failure");
  if (!flowing) return;
  checks.check((1 << b.end(0).width_log2_o) == kLanes && b.end(0).width_log2_o == b.end(1).width_log2_o,
               tag + " full width", "x" + std::to_string(1 << b.end(0).width_log2_o));
  const int before[2] = {b.rx[0].flits, b.rx[1].flits};
  b.run(3000);
  for (int e = 0; e < 2; e++) {
    auto& r = b.rx[e];
    checks.check(r.flits > before[e] + 100 && r.bad_data == 0 && r.bad_order == 0,
                 tag + " flits intact and in order at end " + std::string(1, char('A' + e)),
                 std::to_string(r.flits - before[e]) + " flits, " + std::to_string(r.bad_data) + " bad");
  }
}

// End A's receive lane 1 is lost, so A's detect leaves it out after one
// eighth of the timeout and the link runs narrower. With A's timeout then set
// to zero, a retrain must not wait in detect for the lost lane.
void detect_zero_timeout(uint32_t seed, Checks& checks) {
  const std::string tag = "detect with timeout 0 after a lost lane:";
  Bench b(seed);
  b.init();
  b.lose_lane(1, 1);
  b.run(20);
  b.release(0);
  b.release(1);
  b.run(20);
  b.end(0).link_enable_i = 1;
  b.end(1).link_enable_i = 1;

  bool active = b.run_until(40000, [&] { return both_active(b); });
  checks.check(active, tag + " both ends reach active without lane 1");
  if (!active) return;
  const int width = kLanes == 2 ? 1 : kLanes / 2;
  b.end(0).train_timeout_i = 0;
  b.end(1).train_timeout_i = 0;
  b.run(200);
  const int retrains = b.events[0][event_bit(kEvRetrain)];
  const int before[2] = {b.rx[0].flits, b.rx[1].flits};
  b.end(0).retrain_req_i = 1;
  b.run(2);
  b.end(0).retrain_req_i = 0;
  bool flowing = b.run_until(20000, [&] {
    return both_active(b) && b.events[0][event_bit(kEvRetrain)] > retrains && b.rx[0].flits > before[0] + 20 &&
           b.rx[1].flits > before[1] + 20;
  });
  checks.check(flowing, tag + " retrain requested at A comes back with flits both ways",
               "states " + std::to_string(b.end(0).state_o) + " " + std::to_string(b.end(1).state_o));
  if (!flowing) return;
  checks.check((1 << b.end(0).width_log2_o) == width && b.end(0).width_log2_o == b.end(1).width_log2_o,
               tag + " both ends at x" + std::to_string(width), "x" + std::to_string(1 << b.end(0).width_log2_o));
  checks.check(b.rx[0].bad_data == 0 && b.rx[1].bad_data == 0 && b.rx[0].bad_order == 0 && b.rx[1].bad_order == 0,
               tag + " flits intact and in order");
}

// End A hears nothing, so lock times out at every width and training ends
// in down with the link down event
void down_quiet(uint32_t seed, Checks& checks) {
  const std::string tag = "down:";
  Bench b(seed);
  b.init();
  b.end(0).train_timeout_i = 3000;
  b.end(1).train_timeout_i = 3000;
  b.mute(0, true);
  b.run(20);
  b.release(0);
  b.release(1);
  b.run(20);
  b.end(0).link_enable_i = 1;
  b.end(1).link_enable_i = 1;

  bool down = b.run_until(60000, [&] { return b.down[0]; });
  checks.check(down, tag + " end A ends in down");
  if (!down) return;
  b.run(400);
  checks.check(b.end(0).state_o == kDown, tag + " end A stays in down");
  const int widths = kLanes == 8 ? 4 : kLanes == 4 ? 3 : kLanes == 2 ? 2 : 1;
  checks.check(b.events[0][event_bit(kEvLinkDown)] == 1 && b.events[0][event_bit(kEvTrainFail)] == widths,
               tag + " link down event once, training failure at each width",
               std::to_string(b.events[0][event_bit(kEvTrainFail)]) + " failures");
  // Retrain and down both send nothing. What was queued for the lanes when
  // training ended is dropped in both, so down may not send more of it.
  int retrain_most = -1;
  int down_words = -1;
  for (const auto& tail : b.tails[0]) {
    std::printf("INFO end A: %d lane words in the %d lane cycles after entering %s\n", tail.words, kTailCycles,
                tail.state == kDown ? "down" : "retrain");
    if (tail.state == kRetrain) retrain_most = std::max(retrain_most, tail.words);
    if (tail.state == kDown) down_words = tail.words;
  }
  checks.check(retrain_most >= 0 && down_words >= 0 && down_words <= retrain_most,
               tag + " down sends no more of the queued words than retrain",
               std::to_string(down_words) + " words after down, at most " + std::to_string(retrain_most) +
                   " after retrain");
}

// Resets and retrains of end A while flits are in flight, each at a start
// that moves by 250 ps against both clocks: lane resets of 8, 12 and 20 ns,
// a retrain request, a core reset alone and both resets overlapping. After
// each one the link must come back with every flit intact and in order at
// both ends.
void reset_sweep(uint32_t seed, Checks& checks) {
  const std::string tag = "reset sweep:";
  Bench b(seed);
  b.init();
  b.run(20);
  b.release(0);
  b.release(1);
  b.run(20);
  b.end(0).link_enable_i = 1;
  b.end(1).link_enable_i = 1;
  bool trained = b.run_until(40000, [&] { return both_active(b); });
  checks.check(trained, tag + " both ends reach active");
  if (!trained) return;
  b.run(600);

  enum Kind { kLane8, kLane12, kLane20, kRetrainReq, kCore, kBoth, kKinds };
  const char* names[kKinds] = {"lane reset 8 ns", "lane reset 12 ns", "lane reset 20 ns", "retrain request",
                               "core reset", "core and lane reset"};
  const int kStarts = 16;
  for (int kind = 0; kind < kKinds; kind++) {
    int recovered = 0;
    for (int i = 0; i < kStarts; i++) {
      int fresh_before = b.partner_fresh[1];
      int retrains = b.events[1][event_bit(kEvRetrain)];
      int64_t start = b.now() + 4000 + i * 250;
      switch (kind) {
        case kLane8: b.pulse(0, start, 8000, false, true); break;
        case kLane12: b.pulse(0, start, 12000, false, true); break;
        case kLane20: b.pulse(0, start, 20000, false, true); break;
        case kCore:
          b.pulse(0, start, 8000 + i * 500, true, false);
          b.rx[1].restart_allowed = true;
          break;
        case kBoth:
          b.pulse(0, start, 8000 + i * 500, true, true);
          b.rx[1].restart_allowed = true;
          break;
        default: break;
      }
      if (kind == kRetrainReq) {
        b.run(1 + i % 3);
        b.end(0).retrain_req_i = 1;
        b.run(1);
        b.end(0).retrain_req_i = 0;
      } else {
        b.run_until(100, [&] { return b.pulse_done(0); });
      }
      bool back = b.run_until(80000, [&] {
        return both_active(b) && (b.events[1][event_bit(kEvRetrain)] > retrains || b.partner_fresh[1] > fresh_before);
      });
      if (!back) break;
      int before[2] = {b.rx[0].flits, b.rx[1].flits};
      b.run(400);
      if (b.rx[0].flits > before[0] + 10 && b.rx[1].flits > before[1] + 10) recovered++;
    }
    checks.check(recovered == kStarts, tag + " " + names[kind] + " at " + std::to_string(kStarts) + " starts, link back",
                 std::to_string(recovered) + " recovered");
  }

  for (int s = 0; s < 2; s++) {
    auto& r = b.rx[s];
    checks.check(r.bad_data == 0 && r.bad_order == 0,
                 tag + " flits intact and in order at end " + std::string(1, char('A' + s)),
                 std::to_string(r.flits) + " flits, " + std::to_string(r.bad_data) + " bad, " +
                     std::to_string(r.bad_order) + " out of order, " + std::to_string(r.dropped) + " dropped");
  }
}

// Lane 0 of end A disabled through the control register in mid-flit. A's
// lane 0 must go quiet in active, and B, which still has that lane's lock,
// must retrain by itself on the lost deskew. A then retrains on B's training
// words or on its own request, the lane stays out of training, and the link
// must come back narrower.
//
// The bounds count core cycles of end A from the write. Ahead of the first
// column with lane 0's send bit clear, the lane FIFO holds or has in flight at
// most one flit's words per lane plus TX_LOOP_WORDS (12 at MAX_LANES 2, 8 at
// 4, 7 at 8). The clear word pops at most 3 lane cycles after its write and
// the PHY register adds one, so lane 0 sends nothing from 16 lane cycles
// (64 ns, 24 core cycles) after the write. The channel adds 12 lane cycles and
// B's lane clock phase one more. A lead of more than 22 words at B's PHY ports
// always retrains, and A's other lanes deliver a word every lane cycle, so the
// aligner overruns within 16 + 13 + 23 = 52 lane cycles (208 ns, 75 core
// cycles). B's receive FIFO crossing, aligner and LTSSM get 15 core cycles
// more, for a bound of 90.
constexpr int kDisableQuietCycles = 24;
constexpr int kDisableRetrainCycles = 90;

void lane_disable(uint32_t seed, Checks& checks) {
  const std::string tag = "lane disable:";
  Bench b(seed);
  b.init();
  b.run(20);
  b.release(0);
  b.release(1);
  b.run(20);
  b.end(0).link_enable_i = 1;
  b.end(1).link_enable_i = 1;
  bool trained = b.run_until(40000, [&] { return both_active(b); });
  checks.check(trained, tag + " both ends reach active");
  if (!trained) return;
  b.run(600);
  int retrains = b.events[1][event_bit(kEvRetrain)];
  const int lock_losses = b.events[1][event_bit(kEvLockLoss)];
  b.run(3);

  // Disable in active
  const int64_t written = b.now();
  b.end(0).lane_disable_i = 1;
  b.run(kDisableQuietCycles);
  const int64_t quiet_from = b.lane0_valid[0];
  bool fired = b.run_until(kDisableRetrainCycles - kDisableQuietCycles,
                           [&] { return b.events[1][event_bit(kEvRetrain)] > retrains; });
  const int64_t took = (b.now() - written) / kCorePs;
  checks.check(fired && b.events[1][event_bit(kEvLockLoss)] == lock_losses + 1,
               tag + " end B retrains by itself with the lock loss event within " +
                   std::to_string(kDisableRetrainCycles) + " cycles of A's lane disable",
               fired ? "after " + std::to_string(took) + " cycles" : "no retrain");

  // A's own retrain request, 200 cycles after the write
  b.run(std::max<int64_t>(0, 200 - (b.now() - written) / kCorePs));
  b.end(0).retrain_req_i = 1;
  b.run(1);
  b.end(0).retrain_req_i = 0;
  b.run(1000);
  checks.check(b.events[1][event_bit(kEvRetrain)] == retrains + 1 && b.events[1][event_bit(kEvLockLoss)] == lock_losses + 1,
               tag + " end B retrains once with the lock loss event up to 1000 cycles after A's retrain request",
               std::to_string(b.events[1][event_bit(kEvRetrain)] - retrains) + " retrains, " +
                   std::to_string(b.events[1][event_bit(kEvLockLoss)] - lock_losses) + " lock losses");
  bool back = b.run_until(300000, [&] { return both_active(b) && b.events[1][event_bit(kEvRetrain)] > retrains; });
  checks.check(back, tag + " link back after the retrain",
               "states " + std::to_string(b.end(0).state_o) + " " + std::to_string(b.end(1).state_o));
  if (back) {
    int before[2] = {b.rx[0].flits, b.rx[1].flits};
    b.run(1000);
    checks.check(b.rx[0].flits > before[0] + 50 && b.rx[1].flits > before[1] + 50,
                 tag + " flits after the lane disable", "x" + std::to_string(1 << b.end(0).width_log2_o));
  }
  checks.check(b.lane0_valid[0] == quiet_from,
               tag + " A's lane 0 sends nothing from " + std::to_string(kDisableQuietCycles) +
                   " cycles after the write, in active, retrain, training and active again",
               std::to_string(b.lane0_valid[0] - quiet_from) + " words");
  for (int s = 0; s < 2; s++) {
    auto& r = b.rx[s];
    checks.check(r.bad_data == 0 && r.bad_order == 0,
                 tag + " flits intact and in order at end " + std::string(1, char('A' + s)),
                 std::to_string(r.flits) + " flits");
  }
}

// A lane whose valid goes low while lock and signal detect stay up, with
// no skew on the channel. A gap of 16 words, the most that the deskew
// buffers always absorb, must pass unnoticed, and the lane then stays 16
// words late. Words dropped for 23 lane cycles put the other lanes more than
// 22 words ahead, which must retrain end B with the lock loss event, and the
// link must come back at full width with A retrained by B's training words.
void lane_stall(uint32_t seed, Checks& checks) {
  const std::string tag = "lane stall:";
  const int lane = kLanes > 2 ? 2 : 1;
  Bench b(seed);
  b.init();
  b.run(20);
  b.release(0);
  b.release(1);
  b.run(20);
  b.end(0).link_enable_i = 1;
  b.end(1).link_enable_i = 1;
  bool trained = b.run_until(40000, [&] { return both_active(b); });
  checks.check(trained, tag + " both ends reach active");
  if (!trained) return;
  b.run(600);

  // Absorbed gap
  int retrains[2] = {b.events[0][event_bit(kEvRetrain)], b.events[1][event_bit(kEvRetrain)]};
  int before[2] = {b.rx[0].flits, b.rx[1].flits};
  const int dropped = b.rx[1].dropped;
  b.stall_lane(0, lane, 16, false);
  b.run(3000);
  checks.check(b.events[0][event_bit(kEvRetrain)] == retrains[0] && b.events[1][event_bit(kEvRetrain)] == retrains[1],
               tag + " gap of 16 words on lane " + std::to_string(lane) + " causes no retrain",
               std::to_string(b.events[1][event_bit(kEvRetrain)] - retrains[1]) + " retrains at B");
  {
    auto& r = b.rx[1];
    checks.check(r.flits > before[1] + 300 && r.bad_data == 0 && r.bad_order == 0 && r.gaps == 0 && r.dropped == dropped,
                 tag + " flits at B intact, in order and without loss across the gap",
                 std::to_string(r.flits - before[1]) + " flits, " + std::to_string(r.bad_data) + " bad, " +
                     std::to_string(r.gaps) + " gaps, " + std::to_string(r.dropped - dropped) + " dropped");
  }

  // Gap beyond the deskew buffers
  const int lock_losses = b.events[1][event_bit(kEvLockLoss)];
  retrains[0] = b.events[0][event_bit(kEvRetrain)];
  retrains[1] = b.events[1][event_bit(kEvRetrain)];
  b.stall_lane(0, lane, 23, true);
  bool fired = b.run_until(200, [&] { return b.events[1][event_bit(kEvRetrain)] > retrains[1]; });
  checks.check(fired, tag + " valid low for 23 words retrains end B within 200 cycles");
  checks.check(b.events[1][event_bit(kEvLockLoss)] == lock_losses + 1,
               tag + " lock loss event once at end B",
               std::to_string(b.events[1][event_bit(kEvLockLoss)] - lock_losses));
  bool back = b.run_until(80000, [&] {
    return both_active(b) && b.events[0][event_bit(kEvRetrain)] > retrains[0] &&
           b.events[1][event_bit(kEvRetrain)] > retrains[1];
  });
  checks.check(back, tag + " both ends retrain and return to active",
               "states " + std::to_string(b.end(0).state_o) + " " + std::to_string(b.end(1).state_o));
  if (!back) return;
  checks.check((1 << b.end(0).width_log2_o) == kLanes && b.end(0).width_log2_o == b.end(1).width_log2_o,
               tag + " full width", "x" + std::to_string(1 << b.end(0).width_log2_o));
  before[0] = b.rx[0].flits;
  before[1] = b.rx[1].flits;
  b.run(3000);
  for (int s = 0; s < 2; s++) {
    auto& r = b.rx[s];
    checks.check(r.flits > before[s] + 100 && r.bad_data == 0 && r.bad_order == 0,
                 tag + " flits intact and in order at end " + std::string(1, char('A' + s)),
                 std::to_string(r.flits - before[s]) + " flits, " + std::to_string(r.bad_data) + " bad");
  }
}

// End A's PHY never acknowledges the reset request of its last lane. Detect
// leaves the lane out at one eighth of the timeout and the link comes up on
// the other lanes, but the request must stay high until the acknowledge,
// which comes late and disturbs nothing. The next detect takes the lane back.
// Then every lane of A withholds its acknowledge while link_enable goes low
// and high again during detect, and no request may fall before its
// acknowledge there either.
void reset_unacknowledged(uint32_t seed, Checks& checks) {
  const std::string tag = "reset not acknowledged:";
  const int lane = kLanes - 1;
  const uint32_t lane_bit = 1u << lane;
  const uint32_t all_lanes = (1u << kLanes) - 1;
  Bench b(seed);
  b.init();
  for (int s = 0; s < 2; s++) b.end(s).train_timeout_i = 8000;
  b.hold_ack(0, lane, true);
  b.run(20);
  b.release(0);
  b.release(1);
  b.run(20);
  b.end(0).link_enable_i = 1;
  b.end(1).link_enable_i = 1;

  bool trained = b.run_until(40000, [&] { return both_active(b); });
  checks.check(trained, tag + " both ends reach active without A's lane " + std::to_string(lane));
  if (!trained) return;
  checks.check((1 << b.end(0).width_log2_o) == kLanes / 2 && b.end(0).width_log2_o == b.end(1).width_log2_o,
               tag + " both ends at x" + std::to_string(kLanes / 2), "x" + std::to_string(1 << b.end(0).width_log2_o));
  b.run(500);
  checks.check((b.end(0).phy_rst_req_o & lane_bit) != 0,
               tag + " request of the unacknowledged lane still high in active");

  // Late acknowledge
  const int retrains = b.events[0][event_bit(kEvRetrain)];
  b.hold_ack(0, lane, false);
  b.run(200);
  checks.check((b.end(0).phy_rst_req_o & lane_bit) == 0, tag + " request falls after the late acknowledge");
  checks.check(b.end(0).state_o == kActive && b.events[0][event_bit(kEvRetrain)] == retrains,
               tag + " late acknowledge causes no retrain");
  b.end(0).retrain_req_i = 1;
  b.run(1);
  b.end(0).retrain_req_i = 0;
  bool back = b.run_until(40000, [&] { return both_active(b) && b.events[0][event_bit(kEvRetrain)] > retrains; });
  checks.check(back && (1 << b.end(0).width_log2_o) == kLanes && b.end(0).width_log2_o == b.end(1).width_log2_o,
               tag + " next detect takes the lane back, full width",
               "x" + std::to_string(1 << b.end(0).width_log2_o));
  if (!back) return;
  b.run(500);

  // link_enable low and high again in detect, no acknowledge meanwhile
  for (int j = 0; j < kLanes; j++) b.hold_ack(0, j, true);
  b.end(0).link_enable_i = 0;
  b.run(50);
  b.end(0).link_enable_i = 1;
  b.run(300);
  checks.check(b.end(0).state_o == kDetect && b.end(0).phy_rst_req_o == all_lanes,
               tag + " every request high in detect while no lane acknowledges",
               "state " + std::to_string(b.end(0).state_o));
  b.end(0).link_enable_i = 0;
  b.run(50);
  checks.check(b.end(0).phy_rst_req_o == all_lanes, tag + " every request still high with link_enable low");
  b.end(0).link_enable_i = 1;
  b.run(300);
  for (int j = 0; j < kLanes; j++) b.hold_ack(0, j, false);
  const int before[2] = {b.rx[0].flits, b.rx[1].flits};
  bool flowing = b.run_until(60000, [&] {
    return both_active(b) && b.rx[0].flits > before[0] + 20 && b.rx[1].flits > before[1] + 20;
  });
  checks.check(flowing && (1 << b.end(0).width_log2_o) == kLanes && b.end(0).width_log2_o == b.end(1).width_log2_o,
               tag + " link back at full width once the acknowledges come",
               "states " + std::to_string(b.end(0).state_o) + " " + std::to_string(b.end(1).state_o) + ", x" +
                   std::to_string(1 << b.end(0).width_log2_o));
  checks.check(b.events[0][event_bit(kEvTrainFail)] == 0 && b.events[1][event_bit(kEvTrainFail)] == 0,
               tag + " no training failure");
  for (int s = 0; s < 2; s++) {
    const std::string end_name(1, char('A' + s));
    checks.check(b.req_withdrawn[s] == 0 && b.req_early[s] == 0,
                 tag + " end " + end_name + " never drops a request before its acknowledge or raises one early",
                 std::to_string(b.req_withdrawn[s]) + " withdrawn, " + std::to_string(b.req_early[s]) + " early");
    auto& r = b.rx[s];
    checks.check(r.bad_data == 0 && r.bad_order == 0, tag + " flits intact and in order at end " + end_name,
                 std::to_string(r.flits) + " flits");
  }
}

// A lane_disable bit written at end A in the cycle after A enters lock, or
// configure. A must leave the step through retrain at once, detect must
// leave the lane out, and the link must come up one width narrower with no
// training failure at either end. Both caps are kept: with the bit cleared in
// active and a retrain requested, the link comes back at full width.
void disable_in_training(uint32_t seed, bool configure, Checks& checks) {
  const std::string tag = std::string("lane disable in ") + (configure ? "configure" : "lock") + ":";
  const int lane = 1;
  const int step = configure ? kConfigure : kLock;
  Bench b(seed);
  b.set_random_skew();
  b.init();
  b.run(20);
  b.release(0);
  b.release(1);
  b.run(20);
  b.end(0).link_enable_i = 1;
  b.end(1).link_enable_i = 1;

  bool reached = b.run_until(40000, [&] { return b.end(0).state_o == step; });
  checks.check(reached, tag + " end A reaches the step");
  if (!reached) return;
  b.end(0).lane_disable_i = 1u << lane;
  bool left = b.run_until(20, [&] { return b.end(0).state_o != step; });
  checks.check(left && b.end(0).state_o == kRetrain, tag + " end A retrains within 20 cycles of the write",
               "state " + std::to_string(b.end(0).state_o));

  bool flowing = b.run_until(200000, [&] { return both_active(b) && b.rx[0].flits > 20 && b.rx[1].flits > 20; });
  checks.check(flowing, tag + " flits pass both ways",
               "states " + std::to_string(b.end(0).state_o) + " " + std::to_string(b.end(1).state_o));
  checks.check(b.events[0][event_bit(kEvTrainFail)] == 0 && b.events[1][event_bit(kEvTrainFail)] == 0,
               tag + " no training failure",
               std::to_string(b.events[0][event_bit(kEvTrainFail)]) + " and " +
                   std::to_string(b.events[1][event_bit(kEvTrainFail)]));
  if (!flowing) return;
  checks.check((1 << b.end(0).width_log2_o) == kLanes / 2 && b.end(0).width_log2_o == b.end(1).width_log2_o,
               tag + " both ends at x" + std::to_string(kLanes / 2), "x" + std::to_string(1 << b.end(0).width_log2_o));

  // Lane back in active, then a retrain at full width
  b.end(0).lane_disable_i = 0;
  b.run(100);
  const int retrains = b.events[0][event_bit(kEvRetrain)];
  b.end(0).retrain_req_i = 1;
  b.run(1);
  b.end(0).retrain_req_i = 0;
  const int before[2] = {b.rx[0].flits, b.rx[1].flits};
  bool back = b.run_until(80000, [&] {
    return both_active(b) && b.events[0][event_bit(kEvRetrain)] > retrains && b.rx[0].flits > before[0] + 20 &&
           b.rx[1].flits > before[1] + 20;
  });
  checks.check(back && (1 << b.end(0).width_log2_o) == kLanes && b.end(0).width_log2_o == b.end(1).width_log2_o,
               tag + " full width after the lane returns, caps kept",
               "x" + std::to_string(1 << b.end(0).width_log2_o) + " and x" + std::to_string(1 << b.end(1).width_log2_o));
  for (int s = 0; s < 2; s++) {
    auto& r = b.rx[s];
    checks.check(r.bad_data == 0 && r.bad_order == 0,
                 tag + " flits intact and in order at end " + std::string(1, char('A' + s)),
                 std::to_string(r.flits) + " flits");
  }
}

// End A has RETRAIN_BAD_FLITS 0 and end B a training timeout of 5000. B
// retrains on request while A is in active. A must see B's training words
// fill its flits and retrain too, so that the link comes back instead of B
// timing out at every width and going down.
void partner_retrain_quiet(uint32_t seed, Checks& checks) {
  const std::string tag = "partner retrain with RETRAIN_BAD_FLITS 0:";
  Bench b(seed);
  b.init();
  b.end(0).retrain_bad_flits_i = 0;
  b.end(1).train_timeout_i = 5000;
  b.run(20);
  b.release(0);
  b.release(1);
  b.run(20);
  b.end(0).link_enable_i = 1;
  b.end(1).link_enable_i = 1;

  bool trained = b.run_until(40000, [&] { return both_active(b); });
  checks.check(trained, tag + " both ends reach active");
  if (!trained) return;
  b.run(3000);
  checks.check(b.events[0][event_bit(kEvRetrain)] == 0 && b.events[1][event_bit(kEvRetrain)] == 0,
               tag + " no retrain on the clean link");

  const int before[2] = {b.rx[0].flits, b.rx[1].flits};
  b.end(1).retrain_req_i = 1;
  b.run(1);
  b.end(1).retrain_req_i = 0;
  bool follows = b.run_until(3000, [&] { return b.events[0][event_bit(kEvRetrain)] > 0; });
  checks.check(follows, tag + " end A retrains within 3000 cycles of B's retrain");
  bool back = b.run_until(60000, [&] {
    return both_active(b) && b.rx[0].flits > before[0] + 100 && b.rx[1].flits > before[1] + 100;
  });
  checks.check(back && !b.down[0] && !b.down[1], tag + " link back with flits both ways",
               "states " + std::to_string(b.end(0).state_o) + " " + std::to_string(b.end(1).state_o));
  checks.check((1 << b.end(0).width_log2_o) == kLanes && b.end(0).width_log2_o == b.end(1).width_log2_o,
               tag + " full width", "x" + std::to_string(1 << b.end(0).width_log2_o));
  checks.check(b.events[0][event_bit(kEvTrainFail)] == 0 && b.events[1][event_bit(kEvTrainFail)] == 0,
               tag + " no training failure");
  for (int s = 0; s < 2; s++) {
    auto& r = b.rx[s];
    checks.check(r.bad_data == 0 && r.bad_order == 0,
                 tag + " flits intact and in order at end " + std::string(1, char('A' + s)),
                 std::to_string(r.flits) + " flits");
  }
}

// A core reset of end A in its first detect, 0 to 2 core cycles after its PHY
// acknowledged the reset requests, 3 to 5 core cycles long. The PHY acknowledges
// 3 to 40 lane cycles after a request and keeps the old acknowledge until 2 to
// 11 lane cycles after the reset ends. A must wait for that acknowledge to
// drop, then raise each request again and train only after a new handshake.
void reset_in_detect(uint32_t seed, Checks& checks) {
  const std::string tag = "core reset in detect:";
  std::mt19937 rng(seed);
  Bench b(seed);
  b.init();
  b.set_ack_delay(0, 3 + int(rng() % 38));
  b.run(20);
  b.release(0);
  b.release(1);
  b.run(20);
  b.end(0).link_enable_i = 1;
  b.end(1).link_enable_i = 1;

  bool acked = b.run_until(2000, [&] { return b.any_ack(0); });
  checks.check(acked, tag + " end A's PHY acknowledges the first requests");
  if (!acked) return;
  b.run(int64_t(rng() % 3));
  b.keep_ack_until(0, INT64_MAX);
  const auto acks = b.acks_given[0];
  const int early = b.req_early_any[0];
  b.pulse(0, b.now(), int64_t(3 + rng() % 3) * kCorePs, true, false);
  bool released = b.run_until(100, [&] { return b.pulse_done(0); });
  b.keep_ack_until(0, b.now() + int64_t(2 + rng() % 10) * kLanePs);
  bool locking = b.run_until(5000, [&] { return b.end(0).state_o == kLock; });
  checks.check(released && locking, tag + " end A leaves detect after the reset");
  int renewed = 0;
  for (int j = 0; j < kLanes; j++) renewed += b.acks_given[0][j] > acks[j];
  checks.check(renewed == kLanes, tag + " every lane acknowledged a new request before lock",
               std::to_string(renewed) + " of " + std::to_string(kLanes));
  checks.check(b.req_early_any[0] == early, tag + " no request raised while the old acknowledge is high",
               std::to_string(b.req_early_any[0] - early));

  const int before[2] = {b.rx[0].flits, b.rx[1].flits};
  bool flowing = b.run_until(60000, [&] {
    return both_active(b) && b.rx[0].flits > before[0] + 100 && b.rx[1].flits > before[1] + 100;
  });
  checks.check(flowing, tag + " link comes up with flits both ways");
  checks.check(b.req_early_any[0] == early && b.req_withdrawn[0] == 0,
               tag + " no request raised early or dropped before its acknowledge later on");
}

}  // namespace

int main(int argc, char** argv) {
  Verilated::commandArgs(argc, argv);
  uint32_t seed = argc > 1 ? uint32_t(std::strtoul(argv[1], nullptr, 0)) : 1;
  Checks checks;
  const uint8_t check_string[] = {'1', '2', '3', '4', '5', '6', '7', '8', '9'};
  checks.check(zlib_crc32(check_string, 9) == 0xCBF43926u, "bench CRC-32 check value");
  scenario(seed, false, false, checks);
  scenario(seed + 1, true, true, checks);
  configure_timeout(seed + 2, checks);
  configure_race(seed + 3, 20000, checks);
  configure_race(seed + 4, 40000, checks);
  down_quiet(seed + 5, checks);
  configure_mask(seed + 6, 0, false, checks);
  configure_mask(seed + 7, 20000, false, checks);
  configure_mask(seed + 8, 20000, true, checks);
  marker_lost(seed + 9, checks);
  configure_lane_reset(seed + 10, checks);
  detect_zero_timeout(seed + 11, checks);
  reset_sweep(seed + 6, checks);
  lane_disable(seed + 7, checks);
  lane_stall(seed + 12, checks);
  reset_unacknowledged(seed + 13, checks);
  disable_in_training(seed + 14, false, checks);
  disable_in_training(seed + 15, true, checks);
  partner_retrain_quiet(seed + 16, checks);
  reset_in_detect(seed + 17, checks);
  std::printf("%d passed, %d failed\n", checks.passed, checks.failed);
  return checks.failed == 0 ? 0 : 1;
}

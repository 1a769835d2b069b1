// FEC and CRC bench: transmit pair byte-exact against the model, decode section under errors

#include <algorithm>
#include <cinttypes>
#include <cmath>
#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <deque>
#include <memory>
#include <random>
#include <string>
#include <vector>

#include "Vcll_fec_tb.h"
#include "cll_ref.h"
#include "verilated.h"

using namespace cll_ref;

#ifndef MAX_LANES
#define MAX_LANES 4
#endif

namespace {

constexpr int kBeatBytes = 32 * MAX_LANES;
constexpr int kBeats = 8 / MAX_LANES;
constexpr int kBeatWords = kBeatBytes / 4;
// A lane word every 4 ns against a 2.778 ns core clock
constexpr double kBeatPeriod = 4.0 / (1000.0 / 360.0);
constexpr uint64_t kWatchdog = 2000;

int passed = 0;
int failed = 0;

void check(bool ok, const std::string& name, const std::string& detail = "") {
  if (ok) {
    passed++;
    std::printf("pass %s %s\n", name.c_str(), detail.c_str());
  } else {
    failed++;
    std::printf("FAIL %s %s\n", name.c_str(), detail.c_str());
  }
}

struct Flit {
  uint8_t bytes[256];
};

enum class Pace { kBackToBack, kLineRate, kGaps };

const char* pace_name(Pace pace) {
  return pace == Pace::kBackToBack ? "back_to_back" : pace == Pace::kLineRate ? "line_rate" : "gaps";
}

// Errors applied to a received flit
enum class Damage { kClean, kSymbols, kBurst, kHeavy, kMiscorrect, kLongBurst, kBitFlips };

const char* damage_name(Damage damage) {
  static const char* names[] = {"clean", "symbols", "burst", "heavy", "miscorrect", "long_burst", "bit_flips"};
  return names[int(damage)];
}

struct RxFlit {
  Flit sent;
  Flit received;
  bool train_seen = false;
  bool train_all = false;
  Damage damage = Damage::kClean;
  // Model prediction
  bool uncorrectable = false;
  bool crc_fail = false;
  int corrected_symbols = 0;
  Flit corrected;
  uint64_t last_in = 0;
};

struct Bench {
  std::unique_ptr<VerilatedContext> context;
  std::unique_ptr<Vcll_fec_tb> top;
  uint64_t cycle = 0;

  // Decode events, summed
  uint64_t ev_flits = 0, ev_crc_fail = 0, ev_uncorrectable = 0, ev_symbols = 0;

  explicit Bench(uint64_t seed) {
    context = std::make_unique<VerilatedContext>();
    std::string seed_arg = "+verilator+seed+" + std::to_string(seed % 1000000 + 1);
    const char* args[] = {"fec_tb", seed_arg.c_str(), "+verilator+rand+reset+2"};
    context->commandArgs(3, args);
    top = std::make_unique<Vcll_fec_tb>(context.get());
    top->clk_i = 0;
    top->rst_ni = 1;
    idle_inputs();
    top->eval();
  }

  ~Bench() { top->final(); }

  void idle_inputs() {
    top->flush_i = 0;
    top->tx_valid_i = 0;
    top->tx_first_i = 0;
    top->tx_last_i = 0;
    top->rx_valid_i = 0;
    top->rx_first_i = 0;
    top->rx_last_i = 0;
    top->rx_train_seen_i = 0;
    top->rx_train_all_i = 0;
  }

  void set_beat(bool tx, const uint8_t* bytes) {
    for (int w = 0; w < kBeatWords; w++) {
      uint32_t word = uint32_t(bytes[4 * w]) | uint32_t(bytes[4 * w + 1]) << 8 |
                      uint32_t(bytes[4 * w + 2]) << 16 | uint32_t(bytes[4 * w + 3]) << 24;
      if (tx)
        top->tx_data_i[w] = word;
      else
        top->rx_data_i[w] = word;
    }
  }

  static void get_beat(const VlWide<kBeatWords>& data, uint8_t* bytes) {
    for (int w = 0; w < kBeatWords; w++)
      for (int b = 0; b < 4; b++) bytes[4 * w + b] = uint8_t(data[w] >> (8 * b));
  }

  // Outputs are sampled before the edge, so one register is one cycle of latency
  void settle() {
    top->clk_i = 0;
    top->eval();
  }

  void edge() {
    if (top->ev_flit_o) {
      ev_flits++;
      ev_crc_fail += top->ev_crc_fail_o;
      ev_uncorrectable += top->ev_uncorrectable_o;
      ev_symbols += top->ev_corrected_symbols_o;
    }
    top->clk_i = 1;
    top->eval();
    context->timeInc(1);
    cycle++;
  }

  void reset(int cycles) {
    idle_inputs();
    top->rst_ni = 0;
    settle();
    bool quiet = true;
    for (int i = 0; i < cycles; i++) {
      settle();
      quiet = quiet && !top->tx_valid_o && !top->crc_valid_o && !top->rx_valid_o && !top->ev_flit_o;
      edge();
    }
    // The next beat may come in the first cycle after release
    top->rst_ni = 1;
    quiet_in_reset = quiet;
  }

  bool quiet_in_reset = true;
};

// Beat scheduler: never faster than the line at full width, optional random gaps
struct Pacer {
  Pace pace;
  std::mt19937_64* rng;
  uint64_t origin = 0, index = 0, last = 0;
  bool started = false;

  Pacer(Pace pace_in, std::mt19937_64* rng_in) : pace(pace_in), rng(rng_in) {}

  bool ready(uint64_t now) {
    if (!started) {
      origin = now;
      started = true;
    }
    if (pace == Pace::kBackToBack) return true;
    uint64_t earliest = origin + uint64_t(std::floor(double(index) * kBeatPeriod));
    if (index > 0) earliest = std::max(earliest, last + 1);
    return now >= earliest;
  }

  void sent(uint64_t now) {
    last = now;
    index++;
    if (pace == Pace::kGaps && (*rng)() % 5 == 0) {
      // Restart the line-rate clock after the gap so no catch-up burst follows
      uint64_t gap = 1 + (*rng)() % 6;
      origin = now + gap;
      index = 0;
      last = now + gap - 1;
    }
  }
};

// Random flit with a well-formed link control word
void random_flit(std::mt19937_64& rng, Flit* flit) {
  Lcw lcw = {};
  lcw.is_data = rng() % 4 != 0;
  lcw.seq = uint16_t(rng() & 0x3FF);
  lcw.ack = uint16_t(rng() & 0x3FF);
  lcw.nak_seq = uint16_t(rng() & 0x3FF);
  lcw.nak_gbn = rng() & 1;
  lcw.credit_vc = uint8_t(rng() & 3);
  lcw.credit = uint8_t(rng());
  uint8_t payload[kPayloadBytes];
  for (auto& byte : payload) byte = uint8_t(rng());
  int slots = 0;
  if (lcw.is_data) {
    slots = 1 + int(rng() % kSlots);
    lcw.slot_vc = uint8_t(rng() & 3);
    lcw.slot_count = uint8_t(slots);
    lcw.slot_last = uint16_t(rng() & ((1u << slots) - 1));
  }
  flit_build(flit->bytes, lcw, payload, slots);
}

// Error injection

void hit(uint8_t* byte, std::mt19937_64& rng) { *byte ^= uint8_t(1 + rng() % 255); }

void symbol_errors(uint8_t flit[256], int codeword, int count, std::mt19937_64& rng) {
  std::vector<int> positions;
  while (int(positions.size()) < count) {
    int j = int(rng() % kRsSymbols);
    if (std::find(positions.begin(), positions.end(), j) != positions.end()) continue;
    positions.push_back(j);
    hit(&flit[4 * j + codeword], rng);
  }
}

// Burst on one lane at a link width; every byte of it is changed
void lane_burst(uint8_t flit[256], int width, int length, std::mt19937_64& rng) {
  int lane = int(rng() % unsigned(width));
  int lane_bytes = kFlitBytes / width;
  int start = int(rng() % unsigned(lane_bytes - length + 1));
  for (int k = 0; k < length; k++) hit(&flit[lane_stream_byte(width, lane, start + k)], rng);
}

// Moves codeword c to within two symbols of another codeword whose data differs
// in symbol j, so a bounded-distance decoder corrects it to the wrong word.
void miscorrect(uint8_t flit[256], int codeword, std::mt19937_64& rng) {
  int j = int(rng() % 58);
  uint8_t delta[64] = {};
  delta[j] = uint8_t(1 + rng() % 255);
  rs_encode_codeword(delta);
  flit[4 * j + codeword] ^= delta[j];
  int first = kRsData + int(rng() % 4);
  int second = kRsData + (first - kRsData + 1 + int(rng() % 3)) % 4;
  flit[4 * first + codeword] ^= delta[first];
  flit[4 * second + codeword] ^= delta[second];
}

void damage_flit(RxFlit* rx, Damage damage, std::mt19937_64& rng) {
  rx->damage = damage;
  rx->received = rx->sent;
  uint8_t* flit = rx->received.bytes;
  switch (damage) {
    case Damage::kClean:
      break;
    case Damage::kSymbols:
      for (int c = 0; c < kCodewords; c++) symbol_errors(flit, c, int(rng() % 3), rng);
      break;
    case Damage::kBurst: {
      static const int widths[] = {1, 2, 4, 8};
      lane_burst(flit, widths[rng() % 4], 1 + int(rng() % 8), rng);
      break;
    }
    case Damage::kHeavy: {
      int codeword = int(rng() % kCodewords);
      symbol_errors(flit, codeword, 3 + int(rng() % 4), rng);
      for (int c = 0; c < kCodewords; c++)
        if (c != codeword) symbol_errors(flit, c, int(rng() % 3), rng);
      break;
    }
    case Damage::kMiscorrect:
      miscorrect(flit, int(rng() % kCodewords), rng);
      break;
    case Damage::kLongBurst: {
      static const int widths[] = {1, 2, 4};
      lane_burst(flit, widths[rng() % 3], 9 + int(rng() % 40), rng);
      break;
    }
    case Damage::kBitFlips: {
      int flips = 1 + int(rng() % 24);
      for (int k = 0; k < flips; k++) flit[rng() % 256] ^= uint8_t(1u << (rng() % 8));
      break;
    }
  }
}

void predict(RxFlit* rx) {
  rx->corrected = rx->received;
  RsResult result = rs_decode(rx->corrected.bytes);
  rx->uncorrectable = result.uncorrectable;
  rx->corrected_symbols = result.corrected_symbols;
  rx->crc_fail = !result.uncorrectable && !crc64_check(rx->corrected.bytes);
}

// Receive run

struct RxStats {
  uint64_t flits = 0, clean = 0, corrected = 0, uncorrectable = 0, crc_fail = 0;
  uint64_t corrupted_accepted = 0, status_mismatch = 0, data_mismatch = 0, framing = 0;
  uint64_t miscorrected_caught = 0, symbols = 0;
  // Status bits as the output reported them, to compare with the events
  uint64_t status_crc_fail = 0, status_uncorrectable = 0, status_symbols = 0;
  uint64_t latency_min = UINT64_MAX, latency_max = 0, latency_sum = 0, latency_count = 0;
  bool watchdog = false;
  int reported = 0;
};

void report(RxStats* stats, const std::string& text) {
  if (stats->reported++ < 8) std::printf("  %s\n", text.c_str());
}

struct RxCollector {
  bool active = false;
  int beat = 0;
  Flit flit;
  uint64_t first_out = 0;
  uint64_t lcw = 0;
  bool good = false, crc_fail = false, uncorrectable = false, corrected = false, train_seen = false,
       train_all = false;
  int symbols = 0;
};

// Compares one output flit with the model's prediction
void finish_rx(const RxCollector& out, const RxFlit& expect, bool clean_latency, RxStats* stats) {
  stats->flits++;
  stats->status_crc_fail += out.crc_fail;
  stats->status_uncorrectable += out.uncorrectable;
  stats->status_symbols += uint64_t(out.symbols);
  uint64_t latency = out.first_out - expect.last_in;
  if (expect.damage == Damage::kClean && clean_latency) {
    stats->latency_min = std::min(stats->latency_min, latency);
    stats->latency_max = std::max(stats->latency_max, latency);
    stats->latency_sum += latency;
    stats->latency_count++;
  }

  bool expect_good = !expect.uncorrectable && !expect.crc_fail;
  bool status_ok = out.good == expect_good && out.uncorrectable == expect.uncorrectable &&
                   out.train_seen == expect.train_seen && out.train_all == expect.train_all && out.good == (!out.crc_fail && !out.uncorrectable);
  if (!expect.uncorrectable)
    status_ok = status_ok && out.crc_fail == expect.crc_fail && out.symbols == expect.corrected_symbols &&
                out.corrected == (expect.corrected_symbols > 0);
  if (!status_ok) {
    stats->status_mismatch++;
    char text[256];
    std::snprintf(text, sizeof(text),
                  "status %s flit %" PRIu64 ": good %d crc_fail %d uncorr %d corrected %d symbols %d train %d/%d,"
                  " model good %d crc_fail %d uncorr %d symbols %d train %d/%d",
                  damage_name(expect.damage), stats->flits - 1, out.good, out.crc_fail, out.uncorrectable,
                  out.corrected, out.symbols, out.train_seen, out.train_all, expect_good, expect.crc_fail,
                  expect.uncorrectable, expect.corrected_symbols, expect.train_seen, expect.train_all);
    report(stats, text);
  }

  if (out.good) {
    bool intact = std::memcmp(out.flit.bytes, expect.sent.bytes, kCrcByte) == 0 &&
                  out.lcw == lcw_pack(lcw_get(expect.sent.bytes));
    if (!intact) {
      stats->corrupted_accepted++;
      report(stats, std::string("corrupted flit accepted as good, damage ") + damage_name(expect.damage));
    }
    if (out.corrected)
      stats->corrected++;
    else
      stats->clean++;
    stats->symbols += uint64_t(out.symbols);
  } else if (out.uncorrectable) {
    stats->uncorrectable++;
  } else {
    stats->crc_fail++;
    if (!expect.uncorrectable && std::memcmp(expect.corrected.bytes, expect.sent.bytes, 256) != 0)
      stats->miscorrected_caught++;
  }
}

// Drives flits into the decode section and checks every output flit in order.
// flush_at or reset_at (beat index) interrupts the stream once. A reset drops
// every flit not yet complete at the output. A flush drops them too, except the
// flit whose first beat has already appeared, which must come out whole.
RxStats run_rx(Bench& bench, std::vector<RxFlit>& flits, Pace pace, std::mt19937_64& rng, int interrupt_at = -1,
               bool interrupt_is_reset = false, bool clean_latency = true) {
  RxStats stats;
  Pacer pacer(pace, &rng);
  std::deque<RxFlit*> expected;
  RxCollector out;
  size_t next_flit = 0;
  int next_beat = 0;
  bool all_flit = false;
  int beats_sent = 0;
  bool interrupted = false;
  uint64_t idle = 0;

  while (true) {
    bench.idle_inputs();
    bool feeding = next_flit < flits.size();
    bool flush_cycle = false;

    if (feeding && !interrupted && beats_sent == interrupt_at) {
      interrupted = true;
      if (interrupt_is_reset) {
        bench.reset(3);
        if (!bench.quiet_in_reset) {
          stats.framing++;
          report(&stats, "output valid during reset");
        }
      } else {
        bench.top->flush_i = 1;
        flush_cycle = true;
      }
      // The partial input flit and everything in flight are gone
      if (next_beat != 0) {
        next_beat = 0;
        next_flit++;
      }
      pacer = Pacer(pace, &rng);
      if (interrupt_is_reset) {
        expected.clear();
        out.active = false;
        continue;
      }
    } else if (feeding && pacer.ready(bench.cycle)) {
      RxFlit& rx = flits[next_flit];
      bench.top->rx_valid_i = 1;
      bench.top->rx_first_i = next_beat == 0;
      bench.top->rx_last_i = next_beat == kBeats - 1;
      // A flit of training words only, or now and then a beat of them
      if (next_beat == 0) all_flit = rng() % 8 == 0;
      bench.top->rx_train_all_i = all_flit || rng() % 16 == 0;
      bench.top->rx_train_seen_i = bench.top->rx_train_all_i || rng() % 16 == 0;
      if (next_beat == 0) {
        rx.train_seen = false;
        rx.train_all = true;
      }
      rx.train_seen = rx.train_seen || bench.top->rx_train_seen_i;
      rx.train_all = rx.train_all && bench.top->rx_train_all_i;
      bench.set_beat(false, rx.received.bytes + next_beat * kBeatBytes);
      pacer.sent(bench.cycle);
      beats_sent++;
      if (++next_beat == kBeats) {
        rx.last_in = bench.cycle;
        expected.push_back(&rx);
        next_beat = 0;
        next_flit++;
      }
    }

    bench.settle();
    if (bench.top->rx_valid_o) {
      idle = 0;
      if (bench.top->rx_first_o) {
        if (out.active) {
          stats.framing++;
          report(&stats, "first beat inside a flit");
        }
        out = RxCollector();
        out.active = true;
        out.first_out = bench.cycle;
        out.lcw = bench.top->rx_lcw_o;
        out.good = bench.top->rx_good_o;
        out.crc_fail = bench.top->rx_crc_fail_o;
        out.uncorrectable = bench.top->rx_uncorrectable_o;
        out.corrected = bench.top->rx_corrected_o;
        out.train_seen = bench.top->rx_train_seen_o;
        out.train_all = bench.top->rx_train_all_o;
        out.symbols = bench.top->rx_corrected_symbols_o;
      }
      if (!out.active) {
        stats.framing++;
        report(&stats, "beat outside a flit");
      } else {
        bool same = out.lcw == bench.top->rx_lcw_o && out.good == bool(bench.top->rx_good_o) &&
                    out.crc_fail == bool(bench.top->rx_crc_fail_o) &&
                    out.uncorrectable == bool(bench.top->rx_uncorrectable_o) &&
                    out.symbols == bench.top->rx_corrected_symbols_o;
        bool last_ok = bool(bench.top->rx_last_o) == (out.beat == kBeats - 1);
        if (!same || !last_ok || out.beat >= kBeats) {
          stats.framing++;
          report(&stats, !same ? "status or LCW changes within a flit" : "last marker on the wrong beat");
        }
        if (out.beat < kBeats) Bench::get_beat(bench.top->rx_data_o, out.flit.bytes + out.beat * kBeatBytes);
        out.beat++;
        if (bench.top->rx_last_o) {
          out.active = false;
          if (expected.empty()) {
            stats.framing++;
            report(&stats, "output flit with nothing sent");
          } else {
            finish_rx(out, *expected.front(), clean_latency, &stats);
            expected.pop_front();
          }
        }
      }
    } else if (!feeding) {
      idle++;
    }
    // Only the flit already leaving survives the flush
    if (flush_cycle) {
      if (out.active && !expected.empty()) {
        RxFlit* leaving = expected.front();
        expected.clear();
        expected.push_back(leaving);
      } else {
        expected.clear();
      }
    }
    bench.edge();

    if (!feeding && expected.empty() && !out.active) break;
    if (idle > kWatchdog) {
      stats.watchdog = true;
      std::printf("  watchdog: %zu flits still expected after %" PRIu64 " idle cycles\n", expected.size(), idle);
      break;
    }
  }
  return stats;
}

std::string rx_summary(const RxStats& stats) {
  char text[512];
  std::snprintf(text, sizeof(text),
                "flits %" PRIu64 ": clean %" PRIu64 ", corrected %" PRIu64 " (%" PRIu64
                " symbols), uncorrectable %" PRIu64 ", crc_fail %" PRIu64 " (FEC miscorrections %" PRIu64
                "), corrupted accepted %" PRIu64 ", status mismatches %" PRIu64 ", framing errors %" PRIu64,
                stats.flits, stats.clean, stats.corrected, stats.symbols, stats.uncorrectable, stats.crc_fail,
                stats.miscorrected_caught, stats.corrupted_accepted, stats.status_mismatch, stats.framing);
  return text;
}

bool rx_ok(const RxStats& stats, uint64_t flits) {
  return !stats.watchdog && stats.flits == flits && stats.corrupted_accepted == 0 && stats.status_mismatch == 0 &&
         stats.framing == 0;
}

std::vector<RxFlit> make_rx(std::mt19937_64& rng, int count, const std::vector<Damage>& mix) {
  std::vector<RxFlit> flits(static_cast<size_t>(count));
  for (auto& rx : flits) {
    random_flit(rng, &rx.sent);
    damage_flit(&rx, mix[rng() % mix.size()], rng);
    predict(&rx);
  }
  return flits;
}

// Checks the decode events against the output flits of one run
void check_events(Bench& bench, const RxStats& stats, const std::string& name) {
  bool ok = bench.ev_flits == stats.flits && bench.ev_uncorrectable == stats.status_uncorrectable &&
            bench.ev_crc_fail == stats.status_crc_fail && bench.ev_symbols == stats.status_symbols;
  char text[256];
  std::snprintf(text, sizeof(text),
                "events flit %" PRIu64 " crc_fail %" PRIu64 " uncorrectable %" PRIu64 " symbols %" PRIu64,
                bench.ev_flits, bench.ev_crc_fail, bench.ev_uncorrectable, bench.ev_symbols);
  check(ok, name + "_events", text);
  bench.ev_flits = bench.ev_crc_fail = bench.ev_uncorrectable = bench.ev_symbols = 0;
}

void rx_case(Bench& bench, const std::string& name, std::vector<RxFlit> flits, Pace pace, std::mt19937_64& rng) {
  bench.ev_flits = bench.ev_crc_fail = bench.ev_uncorrectable = bench.ev_symbols = 0;
  RxStats stats = run_rx(bench, flits, pace, rng);
  check(rx_ok(stats, flits.size()), name + "_" + pace_name(pace), rx_summary(stats));
  check_events(bench, stats, name + "_" + pace_name(pace));
}

// Transmit run: CRC stage and encoder output byte-exact, in order

struct TxStats {
  uint64_t flits = 0, crc_mismatch = 0, mismatch = 0, framing = 0;
  uint64_t crc_latency = 0, latency_min = UINT64_MAX, latency_max = 0;
  bool watchdog = false;
};

struct TxCollector {
  bool active = false;
  int beat = 0;
  Flit flit;
  uint64_t first_out = 0;
};

bool collect_tx(bool valid, bool first, bool last, const VlWide<kBeatWords>& data, uint64_t cycle,
                TxCollector* out, uint64_t* framing) {
  if (!valid) return false;
  if (first) {
    if (out->active) (*framing)++;
    *out = TxCollector();
    out->active = true;
    out->first_out = cycle;
  }
  if (!out->active || out->beat >= kBeats || bool(last) != (out->beat == kBeats - 1)) {
    (*framing)++;
    out->active = !last && out->active;
    return false;
  }
  Bench::get_beat(data, out->flit.bytes + out->beat * kBeatBytes);
  out->beat++;
  if (last) out->active = false;
  return last;
}

// encoded, when given, receives the encoder's output flits in order
TxStats run_tx(Bench& bench, int count, Pace pace, std::mt19937_64& rng, int flush_at = -1,
               std::vector<Flit>* encoded = nullptr, bool reset_instead = false) {
  TxStats stats;
  if (encoded) encoded->clear();
  std::vector<Flit> input(static_cast<size_t>(count)), after_crc(static_cast<size_t>(count)), after_fec(static_cast<size_t>(count));
  std::vector<uint64_t> first_in(static_cast<size_t>(count));
  for (int n = 0; n < count; n++) {
    random_flit(rng, &after_fec[size_t(n)]);
    input[size_t(n)] = after_fec[size_t(n)];
    std::memset(input[size_t(n)].bytes + kCrcByte, 0, 24);
    after_crc[size_t(n)] = input[size_t(n)];
    crc64_fill(after_crc[size_t(n)].bytes);
  }

  Pacer pacer(pace, &rng);
  std::deque<int> expect_crc, expect_fec;
  TxCollector crc_out, fec_out;
  int next_flit = 0, next_beat = 0, beats_sent = 0;
  uint64_t idle = 0;
  while (true) {
    bench.idle_inputs();
    bool feeding = next_flit < count;
    if (feeding && beats_sent == flush_at) {
      if (reset_instead) {
        bench.reset(3);
        if (!bench.quiet_in_reset) stats.framing++;
      } else {
        bench.top->flush_i = 1;
      }
      stats.flits = 0;
      pacer = Pacer(pace, &rng);
      if (next_beat != 0) {
        next_beat = 0;
        next_flit++;
      }
      expect_crc.clear();
      expect_fec.clear();
      crc_out.active = fec_out.active = false;
      beats_sent++;
      if (!reset_instead) {
        bench.settle();
        bench.edge();
      }
      continue;
    } else if (feeding && pacer.ready(bench.cycle)) {
      bench.top->tx_valid_i = 1;
      bench.top->tx_first_i = next_beat == 0;
      bench.top->tx_last_i = next_beat == kBeats - 1;
      bench.set_beat(true, input[size_t(next_flit)].bytes + next_beat * kBeatBytes);
      pacer.sent(bench.cycle);
      beats_sent++;
      if (next_beat == 0) first_in[size_t(next_flit)] = bench.cycle;
      if (++next_beat == kBeats) {
        expect_crc.push_back(next_flit);
        expect_fec.push_back(next_flit);
        next_beat = 0;
        next_flit++;
      }
    }

    bench.settle();
    bool any = bench.top->crc_valid_o || bench.top->tx_valid_o;
    if (collect_tx(bench.top->crc_valid_o, bench.top->crc_first_o, bench.top->crc_last_o, bench.top->crc_data_o,
                   bench.cycle, &crc_out, &stats.framing)) {
      if (expect_crc.empty()) {
        stats.framing++;
      } else {
        int n = expect_crc.front();
        expect_crc.pop_front();
        if (std::memcmp(crc_out.flit.bytes, after_crc[size_t(n)].bytes, 256) != 0) stats.crc_mismatch++;
        stats.crc_latency = std::max(stats.crc_latency, crc_out.first_out - first_in[size_t(n)]);
      }
    }
    if (collect_tx(bench.top->tx_valid_o, bench.top->tx_first_o, bench.top->tx_last_o, bench.top->tx_data_o,
                   bench.cycle, &fec_out, &stats.framing)) {
      if (expect_fec.empty()) {
        stats.framing++;
      } else {
        int n = expect_fec.front();
        expect_fec.pop_front();
        stats.flits++;
        if (encoded) encoded->push_back(fec_out.flit);
        if (std::memcmp(fec_out.flit.bytes, after_fec[size_t(n)].bytes, 256) != 0) {
          if (stats.mismatch++ < 4) {
            int byte = 0;
            while (fec_out.flit.bytes[byte] == after_fec[size_t(n)].bytes[byte]) byte++;
            std::printf("  transmit flit %d differs first at byte %d: 0x%02x, model 0x%02x\n", n, byte,
                        fec_out.flit.bytes[byte], after_fec[size_t(n)].bytes[byte]);
          }
        }
        uint64_t latency = fec_out.first_out - first_in[size_t(n)];
        stats.latency_min = std::min(stats.latency_min, latency);
        stats.latency_max = std::max(stats.latency_max, latency);
      }
    }
    idle = any || feeding ? 0 : idle + 1;
    bench.edge();
    if (!feeding && expect_fec.empty() && expect_crc.empty() && !fec_out.active && !crc_out.active) break;
    if (idle > kWatchdog) {
      stats.watchdog = true;
      std::printf("  watchdog: %zu transmit flits still expected\n", expect_fec.size());
      break;
    }
  }
  return stats;
}

void tx_case(Bench& bench, const std::string& name, int count, Pace pace, std::mt19937_64& rng, int flush_at = -1,
             bool reset_instead = false) {
  TxStats stats = run_tx(bench, count, pace, rng, flush_at, nullptr, reset_instead);
  uint64_t expected_flits = flush_at < 0 ? uint64_t(count) : uint64_t(count - (flush_at + kBeats - 1) / kBeats);
  char text[256];
  std::snprintf(text, sizeof(text),
                "flits %" PRIu64 " of %" PRIu64 ", CRC stage mismatches %" PRIu64 ", output mismatches %" PRIu64
                ", framing errors %" PRIu64 ", first beat in to out %" PRIu64 "..%" PRIu64 " cycles",
                stats.flits, expected_flits, stats.crc_mismatch, stats.mismatch, stats.framing,
                stats.latency_min == UINT64_MAX ? 0 : stats.latency_min, stats.latency_max);
  check(!stats.watchdog && stats.flits == expected_flits && stats.mismatch == 0 && stats.crc_mismatch == 0 &&
            stats.framing == 0,
        name + "_" + pace_name(pace), text);
}

// Soak: 200,000 flits through encoder, channel, decoder and CRC

void soak(Bench& bench, uint64_t seed, int total) {
  std::mt19937_64 rng(seed);
  const std::vector<Damage> mix = {Damage::kClean,     Damage::kClean,    Damage::kClean,     Damage::kSymbols,
                                   Damage::kSymbols,   Damage::kSymbols,  Damage::kBurst,     Damage::kBurst,
                                   Damage::kHeavy,     Damage::kBitFlips, Damage::kLongBurst, Damage::kMiscorrect};
  RxStats all;
  uint64_t tx_flits = 0, tx_errors = 0;
  const int chunk = 5000;
  uint64_t cycles_before = bench.cycle;
  bench.ev_flits = bench.ev_crc_fail = bench.ev_uncorrectable = bench.ev_symbols = 0;
  for (int done = 0; done < total; done += chunk) {
    int count = std::min(chunk, total - done);
    // The flits on the channel are the RTL encoder's output
    std::vector<Flit> encoded;
    TxStats tx = run_tx(bench, count, Pace::kBackToBack, rng, -1, &encoded);
    tx_flits += tx.flits;
    tx_errors += tx.mismatch + tx.crc_mismatch + tx.framing + (tx.watchdog ? 1 : 0);
    if (tx.watchdog || encoded.size() != size_t(count)) break;
    std::vector<RxFlit> flits(static_cast<size_t>(count));
    for (int n = 0; n < count; n++) flits[size_t(n)].sent = encoded[size_t(n)];

    for (auto& rx : flits) {
      damage_flit(&rx, mix[rng() % mix.size()], rng);
      predict(&rx);
    }
    Pace pace = (done / chunk) % 2 ? Pace::kGaps : Pace::kLineRate;
    RxStats stats = run_rx(bench, flits, pace, rng);
    all.flits += stats.flits;
    all.clean += stats.clean;
    all.corrected += stats.corrected;
    all.symbols += stats.symbols;
    all.uncorrectable += stats.uncorrectable;
    all.crc_fail += stats.crc_fail;
    all.miscorrected_caught += stats.miscorrected_caught;
    all.status_crc_fail += stats.status_crc_fail;
    all.status_uncorrectable += stats.status_uncorrectable;
    all.status_symbols += stats.status_symbols;
    all.corrupted_accepted += stats.corrupted_accepted;
    all.status_mismatch += stats.status_mismatch;
    all.framing += stats.framing;
    all.watchdog = all.watchdog || stats.watchdog;
    if (stats.watchdog) break;
  }
  std::printf("soak: %s, %" PRIu64 " cycles\n", rx_summary(all).c_str(), bench.cycle - cycles_before);
  std::printf("MEASURED soak corrupted payloads accepted: %" PRIu64 " of %" PRIu64 " flits (target 0)\n",
              all.corrupted_accepted, all.flits);
  check(tx_flits == uint64_t(total) && tx_errors == 0, "soak_encoder_matches_model",
        std::to_string(tx_flits) + " flits encoded, " + std::to_string(tx_errors) + " mismatches");
  check(!all.watchdog && all.flits == uint64_t(total) && all.corrupted_accepted == 0, "soak_zero_corrupted",
        std::to_string(all.corrupted_accepted) + " corrupted accepted");
  check(all.status_mismatch == 0 && all.framing == 0, "soak_status_matches_model");
  check(all.uncorrectable > 0 && all.crc_fail > 0 && all.corrected > 0, "soak_mix_has_every_outcome");
  check_events(bench, all, "soak");
}

}  // namespace

int main(int argc, char** argv) {
  bool run_soak = false;
  uint64_t seed = 1;
  int soak_flits = 200000;
  for (int i = 1; i < argc; i++) {
    std::string arg = argv[i];
    if (arg == "soak")
      run_soak = true;
    else if (arg.rfind("--seed=", 0) == 0)
      seed = std::strtoull(arg.c_str() + 7, nullptr, 0);
    else if (arg.rfind("--soak-flits=", 0) == 0)
      soak_flits = std::atoi(arg.c_str() + 13);
    else if (arg[0] != '+') {
      std::printf("usage: fec_tb [soak] [--seed=N] [--soak-flits=N]\n0 passed, 1 failed\n");
      return 1;
    }
  }
  std::printf("fec bench: MAX_LANES %d, %d beats per flit, seed %" PRIu64 "\n", MAX_LANES, kBeats, seed);

  Bench bench(seed);
  std::mt19937_64 rng(seed);
  bench.reset(4);
  check(bench.quiet_in_reset, "reset_outputs_quiet");

  if (run_soak) {
    soak(bench, seed, soak_flits);
  } else {
    // Transmit byte-exact
    tx_case(bench, "tx_exact", 2000, Pace::kBackToBack, rng);
    tx_case(bench, "tx_exact", 2000, Pace::kGaps, rng);

    // Receive, one error class at a time
    const int n = 1000;
    for (Pace pace : {Pace::kLineRate, Pace::kGaps}) {
      rx_case(bench, "rx_clean", make_rx(rng, n, {Damage::kClean}), pace, rng);
      std::vector<RxFlit> one(n), two(n);
      for (auto* set : {&one, &two}) {
        int per = set == &one ? 1 : 2;
        for (auto& rx : *set) {
          random_flit(rng, &rx.sent);
          rx.damage = Damage::kSymbols;
          rx.received = rx.sent;
          for (int c = 0; c < kCodewords; c++) symbol_errors(rx.received.bytes, c, per, rng);
          predict(&rx);
        }
      }
      rx_case(bench, "rx_one_symbol_per_codeword", one, pace, rng);
      rx_case(bench, "rx_two_symbols_per_codeword", two, pace, rng);
      for (int width : {1, 2, 4, 8}) {
        std::vector<RxFlit> bursts(n / 2);
        for (auto& rx : bursts) {
          random_flit(rng, &rx.sent);
          rx.damage = Damage::kBurst;
          rx.received = rx.sent;
          lane_burst(rx.received.bytes, width, 1 + int(rng() % 8), rng);
          predict(&rx);
        }
        bool all_correctable = true;
        for (auto& rx : bursts) all_correctable = all_correctable && !rx.uncorrectable && !rx.crc_fail;
        check(all_correctable, "model_burst_x" + std::to_string(width) + "_correctable");
        rx_case(bench, "rx_burst_x" + std::to_string(width), bursts, pace, rng);
      }
      rx_case(bench, "rx_three_plus", make_rx(rng, n, {Damage::kHeavy, Damage::kLongBurst, Damage::kBitFlips}),
              pace, rng);
      rx_case(bench, "rx_miscorrect", make_rx(rng, n / 2, {Damage::kMiscorrect}), pace, rng);
    }
    rx_case(bench, "rx_mixed",
            make_rx(rng, 4 * n, {Damage::kClean, Damage::kSymbols, Damage::kBurst, Damage::kHeavy,
                                  Damage::kMiscorrect}),
            Pace::kLineRate, rng);

    // Latency of isolated clean flits, then of clean flits right behind corrected ones
    {
      std::vector<RxFlit> flits = make_rx(rng, 200, {Damage::kClean});
      RxStats all;
      for (auto& rx : flits) {
        std::vector<RxFlit> single = {rx};
        RxStats stats = run_rx(bench, single, Pace::kLineRate, rng);
        for (int idle = 0; idle < 3 + int(rng() % 8); idle++) {
          bench.idle_inputs();
          bench.settle();
          bench.edge();
        }
        all.flits += stats.flits;
        all.status_mismatch += stats.status_mismatch + stats.framing + stats.corrupted_accepted;
        all.latency_min = std::min(all.latency_min, stats.latency_min);
        all.latency_max = std::max(all.latency_max, stats.latency_max);
      }
      std::printf("MEASURED decode latency, isolated clean flit, last beat in to first beat out: %" PRIu64
                  "..%" PRIu64 " cycles\n",
                  all.latency_min, all.latency_max);
      check(all.flits == flits.size() && all.status_mismatch == 0, "rx_latency_isolated");
      bench.ev_flits = bench.ev_crc_fail = bench.ev_uncorrectable = bench.ev_symbols = 0;

      std::vector<RxFlit> queued = make_rx(rng, 2000, {Damage::kSymbols, Damage::kClean});
      RxStats stats = run_rx(bench, queued, Pace::kLineRate, rng);
      std::printf("MEASURED decode latency, clean flits among corrected ones at line rate: %" PRIu64 "..%" PRIu64
                  " cycles\n",
                  stats.latency_min, stats.latency_max);
      check(rx_ok(stats, queued.size()), "rx_latency_queued", rx_summary(stats));
      check_events(bench, stats, "rx_latency_queued");
    }

    // Flush and reset in mid-traffic, then everything after is exact
    for (int trial = 0; trial < 20; trial++) {
      std::vector<RxFlit> flits = make_rx(rng, 40, {Damage::kClean, Damage::kSymbols, Damage::kHeavy});
      int at = (5 + int(rng() % 30)) * kBeats + int(rng() % kBeats);
      bool is_reset = trial % 2;
      RxStats stats = run_rx(bench, flits, Pace::kLineRate, rng, at, is_reset);
      // Flits that completed at the output before the interrupt are counted too
      uint64_t after = flits.size() - uint64_t((at + kBeats - 1) / kBeats);
      bool ok = !stats.watchdog && stats.flits >= after && stats.corrupted_accepted == 0 &&
                stats.status_mismatch == 0 && stats.framing == 0;
      check(ok, std::string(is_reset ? "rx_reset" : "rx_flush") + "_mid_traffic_" + std::to_string(trial),
            rx_summary(stats));
      bench.ev_flits = bench.ev_crc_fail = bench.ev_uncorrectable = bench.ev_symbols = 0;
    }
    for (int trial = 0; trial < 20; trial++)
      tx_case(bench, std::string(trial % 2 ? "tx_reset" : "tx_flush") + "_mid_traffic_" + std::to_string(trial), 40,
              trial % 4 < 2 ? Pace::kGaps : Pace::kBackToBack, rng,
              (5 + int(rng() % 30)) * kBeats + int(rng() % kBeats), trial % 2);
  }

  std::printf("%d passed, %d failed\n", passed, failed);
  return failed ? 1 : 0;
}

// Aligner and de-striping testbench: skewed, reordered lanes carrying training
// words, the start marker and flits, checked against the test's own streams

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

#include "Vcll_aligner_tb.h"
#include "verilated.h"

#ifndef MAX_LANES
#define MAX_LANES 4
#endif

namespace {

constexpr int kLanes = MAX_LANES;
constexpr int kLaneBytes = 32;
constexpr int kFlitBytes = 256;
constexpr int kSegments = kFlitBytes / kLaneBytes;
constexpr int kBeatBytes = kLaneBytes * kLanes;
constexpr int kBeatsPerFlit = kSegments / kLanes;
constexpr int kMaxSkew = 16;
constexpr int kCorePs = 2778;
constexpr int kLanePs = 4000;
constexpr uint64_t kTsSync = 0x1E78E1875A3CC3A5ull;
constexpr int kLaneIdxBits = kLanes > 4 ? 3 : (kLanes > 2 ? 2 : 1);

enum TsType : uint8_t { kTsLock = 1, kTsConfig = 2, kTsStart = 3 };

using Word = std::array<uint8_t, kLaneBytes>;

// CRC-32 as zlib computes it, table driven
uint32_t crc_table[256];

void crc_init() {
  for (uint32_t n = 0; n < 256; n++) {
    uint32_t c = n;
    for (int k = 0; k < 8; k++) c = (c & 1) ? 0xEDB88320u ^ (c >> 1) : c >> 1;
    crc_table[n] = c;
  }
}

uint32_t zlib_crc32(const uint8_t* data, size_t len) {
  uint32_t c = 0xFFFFFFFFu;
  for (size_t i = 0; i < len; i++) c = crc_table[(c ^ data[i]) & 0xFF] ^ (c >> 8);
  return c ^ 0xFFFFFFFFu;
}

Word make_ts(uint8_t type, uint8_t lane, uint16_t index) {
  Word w{};
  for (int i = 0; i < 8; i++) w[i] = uint8_t(kTsSync >> (8 * i));
  w[8] = type;
  w[9] = lane;
  w[10] = uint8_t(index);
  w[11] = uint8_t(index >> 8);
  w[12] = 0x0F;
  w[13] = kLanes;
  w[14] = 4;
  w[15] = 7;
  w[16] = 7;
  w[17] = 0x04;
  w[18] = 0x55;
  w[19] = 0x01;
  w[20] = 4;
  uint32_t crc = zlib_crc32(w.data(), 28);
  for (int i = 0; i < 4; i++) w[28 + i] = uint8_t(crc >> (8 * i));
  return w;
}

struct Checks {
  int passed = 0;
  int failed = 0;
  void check(bool ok, const std::string& name, const std::string& detail = "") {
    if (ok) {
      passed++;
    } else {
      failed++;
      std::printf("FAIL %s %s\n", name.c_str(), detail.c_str());
    }
  }
};

struct Case {
  std::string name;
  int width;
  std::array<int, kLanes> partner_lane;  // partner lane carried by each physical lane
  std::array<int, kLanes> skew;
  uint16_t first_index;
  int flits;
  bool corrupt_early;
  bool over_skew;  // one lane past the deskew range: the step must not finish
  uint32_t seed;
};

struct Arrival {
  int64_t time_ps;
  Word word;
  int column;
};

// One column leaves the partner per lane tick, or an idle tick passes
struct Column {
  bool flit;
  int flit_id;
  std::array<bool, kLanes> has;
  std::array<Word, kLanes> word;
};

void set_lane_word(Vcll_aligner_tb* tb, int lane, const Word& w) {
  for (int j = 0; j < kLaneBytes / 4; j++) {
    uint32_t v = uint32_t(w[4 * j]) | uint32_t(w[4 * j + 1]) << 8 | uint32_t(w[4 * j + 2]) << 16 |
                 uint32_t(w[4 * j + 3]) << 24;
    tb->word_i[lane * 8 + j] = v;
  }
}

Word get_ts_word(Vcll_aligner_tb* tb, int lane) {
  Word w{};
  for (int j = 0; j < kLaneBytes / 4; j++) {
    uint32_t v = tb->ts_o[lane * 8 + j];
    for (int b = 0; b < 4; b++) w[4 * j + b] = uint8_t(v >> (8 * b));
  }
  return w;
}

uint8_t beat_byte(Vcll_aligner_tb* tb, int i) { return uint8_t(tb->beat_data_o[i / 4] >> (8 * (i % 4))); }

void run_case(const Case& c, Checks& checks, bool with_flush) {
  std::mt19937 rng(c.seed);
  const int width = c.width;
  int width_log2 = 0;
  while ((1 << width_log2) < width) width_log2++;

  // Partner streams
  std::vector<Column> columns;
  uint16_t index = c.first_index;
  auto push_ts = [&](uint8_t type) {
    Column col{};
    col.flit = false;
    col.flit_id = -1;
    for (int t = 0; t < kLanes; t++) {
      col.has[t] = true;
      col.word[t] = make_ts(type, uint8_t(t), index);
    }
    columns.push_back(col);
    index++;
  };
  for (int i = 0; i < (c.over_skew ? 30000 : 80); i++) push_ts(kTsLock);
  // Narrowing to the width lanes happens early in configure. A late lane left
  // out by it leaves up to 16 words to drain on the others first, so the
  // configure phase is long enough for that before the marker.
  for (int i = 0; i < 80 || (index % 4) != 0; i++) push_ts(kTsConfig);
  for (int i = 0; i < 4; i++) push_ts(kTsStart);

  std::vector<std::vector<uint8_t>> flits(c.flits, std::vector<uint8_t>(kFlitBytes));
  std::vector<bool> flit_has_ts(c.flits, false);
  std::vector<int> flit_ts_segment(c.flits, -1);
  for (int f = 0; f < c.flits; f++) {
    for (auto& b : flits[f]) b = uint8_t(rng());
    // Every fifth flit carries a valid training word as payload
    if (f % 5 == 2) {
      int s = int(rng() % kSegments);
      Word ts = make_ts(kTsConfig, uint8_t(s % width), uint16_t(rng()));
      std::copy(ts.begin(), ts.end(), flits[f].begin() + s * kLaneBytes);
      flit_has_ts[f] = true;
      flit_ts_segment[f] = s;
    }
    for (int k = 0; k < kSegments / width; k++) {
      Column col{};
      col.flit = true;
      col.flit_id = f;
      for (int l = 0; l < width; l++) {
        int s = k * width + l;
        col.has[l] = true;
        std::copy(flits[f].begin() + s * kLaneBytes, flits[f].begin() + (s + 1) * kLaneBytes,
                  col.word[l].begin());
      }
      columns.push_back(col);
    }
  }
  if (c.corrupt_early) columns[1].word[0][20] ^= 0x10;

  // Lane arrivals at the core: skew in lane words, a random clock phase and
  // jitter below one core cycle, at most one word a cycle per lane
  std::array<std::deque<Arrival>, kLanes> lanes;
  int64_t tick = 0;
  std::vector<int64_t> column_tick(columns.size());
  for (size_t k = 0; k < columns.size(); k++) {
    if (rng() % 8 == 0) tick++;
    column_tick[k] = tick++;
  }
  for (int p = 0; p < kLanes; p++) {
    int t = c.partner_lane[p];
    for (size_t k = 0; k < columns.size(); k++) {
      if (!columns[k].has[t]) continue;
      int64_t when = (column_tick[k] + c.skew[p]) * kLanePs + int64_t(rng() % kCorePs);
      lanes[p].push_back({when, columns[k].word[t], int(k)});
    }
  }

  // Expected receive lane map: logical lane l is the lane carrying partner lane l
  std::array<int, kLanes> rx_map{};
  uint32_t width_lanes = 0;
  for (int p = 0; p < kLanes; p++) {
    if (c.partner_lane[p] < width) {
      rx_map[c.partner_lane[p]] = p;
      width_lanes |= 1u << p;
    }
  }
  for (int l = width; l < kLanes; l++) rx_map[l] = rx_map[0];

  auto tb = std::make_unique<Vcll_aligner_tb>();
  tb->clk_i = 0;
  tb->rst_ni = 0;
  tb->width_log2_i = width_log2;
  uint32_t map_bits = 0;
  for (int l = 0; l < kLanes; l++) map_bits |= uint32_t(rx_map[l]) << (l * kLaneIdxBits);
  tb->rx_lane_map_i = map_bits;
  tb->flush_i = 0;
  tb->restart_i = 0;
  tb->lanes_i = (1u << kLanes) - 1;
  tb->word_valid_i = 0;
  tb->eval();

  const int64_t phase = int64_t(rng() % kCorePs);
  std::vector<int64_t> col_last_arrival(columns.size(), -1);
  std::deque<int> flit_columns_pending;
  int beats_seen = 0;
  int beat_errors = 0;
  int first_last_errors = 0;
  int train_seen_errors = 0;
  int train_all_errors = 0;
  int latency_errors = 0;
  int ts_columns = 0;
  int ts_set_errors = 0;
  int ts_index_errors = 0;
  int ts_lane_errors = 0;
  bool have_last_ts_index = false;
  uint16_t last_ts_index = 0;
  bool narrowed = false;
  int64_t deskew_cycle = -1;
  int64_t lock_cycle = -1;
  const int64_t watchdog = 40000;
  int64_t cycle = 0;
  bool done = false;

  for (cycle = 0; cycle < watchdog && !done; cycle++) {
    const int64_t now = phase + cycle * kCorePs;
    tb->rst_ni = cycle >= 3;
    tb->restart_i = cycle == 6;
    tb->flush_i = 0;

    uint32_t valid = 0;
    for (int p = 0; p < kLanes; p++) {
      if (cycle >= 8 && !lanes[p].empty() && lanes[p].front().time_ps <= now) {
        valid |= 1u << p;
        set_lane_word(tb.get(), p, lanes[p].front().word);
        int k = lanes[p].front().column;
        if ((width_lanes >> p) & 1 || !columns[k].flit) {
          col_last_arrival[k] = std::max<int64_t>(col_last_arrival[k], cycle);
        }
        if (columns[k].flit && ((width_lanes >> p) & 1)) {
          bool last = true;
          for (int q = 0; q < kLanes; q++) {
            if (q != p && ((width_lanes >> q) & 1)) {
              // Still waiting for another lane's word of this column
              for (auto& a : lanes[q]) {
                if (a.column == k) last = false;
                if (a.column >= k) break;
              }
            }
          }
          if (last) flit_columns_pending.push_back(k);
        }
        lanes[p].pop_front();
      }
    }
    tb->word_valid_i = valid;
    const uint32_t lanes_now = tb->lanes_i;

    tb->clk_i = 1;
    tb->eval();

    // Training columns after deskew
    if (tb->ts_valid_o) {
      ts_columns++;
      if (tb->ts_valid_o != lanes_now) ts_set_errors++;
      int ref = -1;
      for (int p = 0; p < kLanes; p++) {
        if (!((tb->ts_valid_o >> p) & 1)) continue;
        Word w = get_ts_word(tb.get(), p);
        uint16_t idx = uint16_t(w[10] | w[11] << 8);
        if (ref < 0) ref = idx;
        if (idx != ref) ts_index_errors++;
        if (w[9] != c.partner_lane[p]) ts_lane_errors++;
        if (!narrowed && w[8] == kTsConfig) {
          narrowed = true;
        }
      }
      if (have_last_ts_index && uint16_t(ref) != uint16_t(last_ts_index + 1)) ts_index_errors++;
      have_last_ts_index = true;
      last_ts_index = uint16_t(ref);
    }
    if (lock_cycle < 0 && tb->lane_locked_o == (1u << kLanes) - 1) lock_cycle = cycle;
    if (deskew_cycle < 0 && tb->deskewed_o) deskew_cycle = cycle;

    // Flit columns leave one cycle after their last lane word arrives
    if (tb->col_valid_o) {
      if (flit_columns_pending.empty()) {
        latency_errors++;
      } else {
        int k = flit_columns_pending.front();
        flit_columns_pending.pop_front();
        if (col_last_arrival[k] != cycle) latency_errors++;
      }
    }

    if (tb->beat_valid_o) {
      int f = beats_seen / kBeatsPerFlit;
      int b = beats_seen % kBeatsPerFlit;
      if (f < c.flits) {
        for (int i = 0; i < kBeatBytes; i++) {
          if (beat_byte(tb.get(), i) != flits[f][b * kBeatBytes + i]) {
            beat_errors++;
            break;
          }
        }
        if (tb->beat_first_o != (b == 0) || tb->beat_last_o != (b == kBeatsPerFlit - 1)) {
          first_last_errors++;
        }
        bool expect_seen = flit_has_ts[f] && flit_ts_segment[f] / kLanes == b;
        if (bool(tb->beat_train_seen_o) != expect_seen) train_seen_errors++;
        // A flit holds at most one training word here, never a beat of them
        if (tb->beat_train_all_o) train_all_errors++;
      } else {
        beat_errors++;
      }
      beats_seen++;
    }

    tb->clk_i = 0;
    tb->eval();

    // The LTSSM narrows the aligner to the lanes of the width during configure
    if (narrowed) tb->lanes_i = width_lanes;

    bool all_sent = true;
    for (auto& l : lanes) all_sent = all_sent && l.empty();
    if (all_sent && beats_seen >= c.flits * kBeatsPerFlit) done = true;
  }

  const std::string tag = c.name + ":";
  if (c.over_skew) {
    checks.check(lock_cycle >= 0, tag + " all lanes locked");
    checks.check(deskew_cycle < 0, tag + " no deskew past the range",
                 "deskewed at cycle " + std::to_string(deskew_cycle));
    tb->final();
    return;
  }
  checks.check(lock_cycle >= 0, tag + " all lanes locked");
  checks.check(deskew_cycle >= 0, tag + " deskewed");
  checks.check(ts_columns > 0 && ts_set_errors == 0, tag + " training columns on every lane",
               std::to_string(ts_set_errors) + " of " + std::to_string(ts_columns));
  checks.check(ts_index_errors == 0, tag + " deskewed indices equal and consecutive",
               std::to_string(ts_index_errors));
  checks.check(ts_lane_errors == 0, tag + " received lane numbers", std::to_string(ts_lane_errors));
  checks.check(beats_seen == c.flits * kBeatsPerFlit && beat_errors == 0, tag + " beats",
               std::to_string(beats_seen) + " beats, " + std::to_string(beat_errors) + " wrong");
  checks.check(first_last_errors == 0, tag + " first and last marks");
  checks.check(train_seen_errors == 0, tag + " training word seen in payload",
               std::to_string(train_seen_errors));
  checks.check(train_all_errors == 0, tag + " no payload beat taken for training words only",
               std::to_string(train_all_errors));
  checks.check(latency_errors == 0, tag + " column latency one cycle",
               std::to_string(latency_errors));
  checks.check(cycle < watchdog, tag + " finished before the cycle watchdog");

  if (with_flush) {
    tb->flush_i = 1;
    tb->clk_i = 1;
    tb->eval();
    tb->clk_i = 0;
    tb->flush_i = 0;
    tb->eval();
    tb->clk_i = 1;
    tb->eval();
    checks.check(!tb->deskewed_o && tb->lane_locked_o == 0 && !tb->col_valid_o,
                 tag + " flush clears lock and deskew");
    tb->clk_i = 0;
    tb->eval();
  }
  tb->final();
}

}  // namespace

int main(int argc, char** argv) {
  Verilated::commandArgs(argc, argv);
  uint32_t seed = argc > 1 ? uint32_t(std::strtoul(argv[1], nullptr, 0)) : 1;
  crc_init();

  Checks checks;
  const uint8_t check_text[] = "123456789";
  checks.check(zlib_crc32(check_text, 9) == 0xCBF43926u, "test CRC-32 check value");

  std::mt19937 rng(seed);
  std::vector<Case> cases;
  for (int width = kLanes; width >= 1; width /= 2) {
    for (int order = 0; order < 3; order++) {
      for (int skew_kind = 0; skew_kind < 4; skew_kind++) {
        Case c{};
        c.width = width;
        for (int p = 0; p < kLanes; p++) c.partner_lane[p] = order == 1 ? kLanes - 1 - p : p;
        if (order == 2) std::shuffle(c.partner_lane.begin(), c.partner_lane.end(), rng);
        for (int p = 0; p < kLanes; p++) {
          switch (skew_kind) {
            case 0: c.skew[p] = 0; break;
            case 1: c.skew[p] = int(rng() % (kMaxSkew + 1)); break;
            case 2: c.skew[p] = p == kLanes - 1 ? kMaxSkew : 0; break;
            default: c.skew[p] = p == 0 ? kMaxSkew : int(rng() % (kMaxSkew + 1)); break;
          }
        }
        c.first_index = skew_kind == 3 ? uint16_t(65500) : uint16_t(rng());
        c.flits = 12;
        c.corrupt_early = skew_kind == 1;
        c.seed = rng();
        static const char* orders[] = {"straight", "reversed", "shuffled"};
        static const char* skews[] = {"no skew", "random skew", "last lane 16", "lane 0 16"};
        c.name = "x" + std::to_string(width) + " " + orders[order] + " " + skews[skew_kind];
        cases.push_back(c);
      }
    }
  }

  // One lane 32 lane ticks late, about 28 words of index skew with the idle
  // ticks, past the 20 words a deskew buffer holds
  if (kLanes > 1) {
    Case c{};
    c.width = kLanes;
    for (int p = 0; p < kLanes; p++) c.partner_lane[p] = p;
    for (int p = 0; p < kLanes; p++) c.skew[p] = p == 1 ? 2 * kMaxSkew : 0;
    c.first_index = uint16_t(rng());
    c.flits = 2;
    c.over_skew = true;
    c.seed = rng();
    c.name = "x" + std::to_string(kLanes) + " lane 1 32 ticks late";
    cases.push_back(c);
  }

  for (size_t i = 0; i < cases.size(); i++) run_case(cases[i], checks, i == 0);

  std::printf("%d passed, %d failed\n", checks.passed, checks.failed);
  return checks.failed == 0 ? 0 : 1;
}

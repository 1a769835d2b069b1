// Retrains per loss at replay limit 0 with the re-NAK off, over a sweep of resume timing

#include <algorithm>
#include <cstdarg>
#include <cstdio>

#include "case_tests.h"
#include "cll_regs.h"
#include "register_map.h"

namespace tb {
namespace {

using namespace cases;

std::string text_of(const char* format, ...) __attribute__((format(printf, 1, 2)));
std::string text_of(const char* format, ...) {
  char text[600];
  va_list args;
  va_start(args, format);
  std::vsnprintf(text, sizeof(text), format, args);
  va_end(args);
  return text;
}

// One lost flit and the traffic around it. Messages are 14 slots on channel 0,
// so each one is exactly one new data flit.
struct Episode {
  int before = 0;      // flits sent ahead of the lost one
  int gap = 0;         // core cycles from the last of those on the wire to the lost one's burst
  int after = 0;       // flits sent behind the lost one in its burst
  int ack_shift = 0;   // lane cycles added to B's PHY reset acknowledge, or to A's when negative
  int ready_words = 0;  // B's first words showing rx_ready lost on each lane in every training
};

constexpr int kSlotsPerFlit = 14;
constexpr int kDefaultAckDelay = 6;
constexpr uint64_t kDeliveryCycles = 20000;
constexpr uint64_t kQuietCycles = 4000;

}  // namespace

// A's REPLAY_LIMIT and RENAK_INTERVAL are 0 (and B's too with both_ends, which
// also sends the same bursts and loses its own flit). Each episode loses the
// first copy of one data flit of A at B, with a few flits around it. The
// episodes sweep the flits behind the loss and a PHY reset acknowledge delay
// at one end, and the flits ahead of it rotate with the episode number. With
// ready_loss they also sweep how many of B's first words showing rx_ready are
// lost in each training, which moves A's resume later against B's.
int test_limit_probe(Checks& checks, uint64_t seed, bool trace, const LimitProbe& variant) {
  PairOptions options = cases::options(seed, trace, variant.name);
  if (variant.delay_ab && variant.delay_ba) {
    options.channel_delay_ps[0] = uint64_t(variant.delay_ab) * kLanePeriod;
    options.channel_delay_ps[1] = uint64_t(variant.delay_ba) * kLanePeriod;
  }
  LinkPair pair(checks, options);
  if (!bring_up(pair, "training")) return 1;
  const int width = pair.monitor[0].width();
  pair.set_ready_prob(1.0);

  // Registers
  bool written = write_reg(pair, 0, CLL_REG_REPLAY_LIMIT, 0) && write_reg(pair, 0, CLL_REG_RENAK_INTERVAL, 0);
  if (variant.both_ends)
    written = write_reg(pair, 1, CLL_REG_REPLAY_LIMIT, 0) && write_reg(pair, 1, CLL_REG_RENAK_INTERVAL, 0) && written;
  uint32_t values[kSides][2] = {};
  for (int side = 0; side < kSides; side++)
    written = read_reg(pair, side, CLL_REG_REPLAY_LIMIT, &values[side][0]) &&
              read_reg(pair, side, CLL_REG_RENAK_INTERVAL, &values[side][1]) && written;
  const bool b_zero = values[1][0] == 0 && values[1][1] == 0;
  checks.check(written && values[0][0] == 0 && values[0][1] == 0 && b_zero == variant.both_ends, "registers",
               text_of("A REPLAY_LIMIT %u RENAK_INTERVAL %u, B REPLAY_LIMIT %u RENAK_INTERVAL %u", values[0][0],
                       values[0][1], values[1][0], values[1][1]));

  // Episode grid
  std::vector<int> afters = {0, 1, 2, 3, 5, 8, 12};
  if (variant.ready_loss) afters = {0, 1, 2, 5};
  const int befores[][2] = {{0, 0}, {1, 0}, {2, 100}, {1, 400}};
  std::vector<Episode> episodes;
  const int shift_step = 16;
  const int shift_offset = int(seed * 5 % shift_step);
  for (int shift = -variant.shift_span; shift <= variant.shift_span; shift += shift_step)
    for (int after : afters) {
      Episode episode;
      episode.after = after;
      episode.ack_shift = shift + (shift < 0 ? -shift_offset : shift_offset);
      const int rotation = int(episodes.size() % 4);
      episode.before = befores[rotation][0];
      episode.gap = befores[rotation][1];
      episodes.push_back(episode);
    }
  if (variant.ready_loss) {
    std::vector<Episode> swept;
    for (int words = 0; words <= 7; words++)
      for (Episode episode : episodes) {
        episode.ready_words = words;
        swept.push_back(episode);
      }
    episodes = swept;
  }

  uint32_t lt_before[kSides] = {};
  bool counts_read = read_count(pair, 0, CLL_CNT_LT_RETRAINS, &lt_before[0]) &&
                     read_count(pair, 1, CLL_CNT_LT_RETRAINS, &lt_before[1]);

  // Wire state shared by the hooks
  int32_t last_new[kSides] = {-1, -1};  // newest new data seq seen on each wire
  int32_t target[kSides] = {-1, -1};    // seq to lose, by sender
  bool lost[kSides] = {};
  bool acked = false;  // B's ack has covered A's lost flit
  int ready_losses = 0, ready_lost[kLanes] = {};
  uint64_t ready_words_lost = 0;
  uint64_t markers[kSides] = {};
  bool in_marker[kSides] = {};
  // Times in ps: start markers on each wire, A's copies of the lost flit at its
  // transmit port, and B's NAKs of it that got through, sent and at A's receive port
  std::vector<uint64_t> marker_times[kSides], copies;
  std::vector<std::pair<uint64_t, uint64_t>> naks;
  std::vector<std::string> timeline;
  uint64_t episode_start_ps = 0;
  auto cycle = [&](uint64_t ps) { return double(ps - episode_start_ps) / double(kCorePeriod); };
  auto event = [&](uint64_t ps, const std::string& text) {
    if (timeline.size() < 60) timeline.push_back(text_of("%7.0f %s", cycle(ps), text.c_str()));
  };

  pair.corrupt_hook = [&](const FlitInfo& info) {
    const int side = info.side;
    // The first copy on the wire is lost, which is a resend when a retrain's
    // flush stopped the new flit on its way out
    if (!info.lcw.is_data || lost[side] || target[side] < 0 || info.lcw.seq != uint16_t(target[side])) return false;
    lost[side] = true;
    return true;
  };
  pair.flit_observer = [&](const FlitInfo& info, bool corrupted, uint64_t received) {
    const int side = info.side;
    if (info.lcw.is_data && info.is_new) last_new[side] = info.lcw.seq;
    if (target[0] < 0) return;
    const uint16_t seq = uint16_t(target[0]);
    if (side == 0 && info.lcw.is_data && info.lcw.seq == seq) {
      event(info.time, text_of("A sends %s flit %u%s, at B in %.0f", info.is_new ? "new" : "resent", seq,
                               corrupted ? ", lost" : "", cycle(received)));
      if (!info.is_new) copies.push_back(info.time);
    }
    if (side == 1 && info.lcw.nak_seq != info.lcw.ack && info.lcw.nak_seq == seq) {
      event(info.time, text_of("B sends %sNAK %u (ack %u)%s, at A in %.0f", info.lcw.nak_gbn ? "go-back-N " : "", seq,
                               info.lcw.ack, corrupted ? ", lost" : "", cycle(received)));
      if (!corrupted && !info.lcw.nak_gbn) naks.emplace_back(info.time, received);
    }
    if (side == 1 && !corrupted && !acked && uint16_t(info.lcw.ack - seq) < 512) {
      acked = true;
      event(info.time, text_of("B acks %u, at A in %.0f", info.lcw.ack, cycle(received)));
    }
  };
  for (int side = 0; side < kSides; side++)
    pair.channel[side].word_hook = [&, side](int lane, const LaneWord& word, uint64_t now) {
      cll_ref::TsWord ts;
      const bool parsed = cll_ref::ts_parse(word.data(), &ts);
      const bool start = parsed && ts.type == cll_ref::kTsStart;
      if (lane == 0 && start && !in_marker[side]) {
        markers[side]++;
        if (target[0] >= 0) {
          event(now, text_of("%s starts its marker (E %u)", side_name(side).c_str(), ts.expected_seq));
          marker_times[side].push_back(now);
        }
      }
      if (lane == 0) in_marker[side] = start;

      // B's first words showing rx_ready in each training of the episode, on
      // every lane, keeping the last column of its marker
      if (side != 1 || !parsed) return false;
      if (ts.type == cll_ref::kTsLock) ready_lost[lane] = 0;
      const bool ready = (ts.type == cll_ref::kTsConfig && (ts.flags & cll_ref::kTsRxReady)) ||
                         (start && ts.index % 4 != 3);
      if (!ready || !lost[0] || ready_lost[lane] >= ready_losses) return false;
      ready_lost[lane]++;
      ready_words_lost++;
      return true;
    };

  // A few messages from B with the hooks in place, so its newest seq is known
  pair.source[1][0].config = SourceConfig();
  pair.source[1][0].config.enabled = true;
  pair.source[1][0].config.max_messages = 4;
  pair.run_until([&] { return pair.board[1][0].delivered >= 4; }, 20000);

  const int senders = variant.both_ends ? 2 : 1;
  auto settled = [&] {
    for (int side = 0; side < senders; side++)
      if (pair.source[side][0].accepted_messages < pair.source[side][0].config.max_messages ||
          pair.source[side][0].busy() || pair.board[side][0].outstanding() > 0)
        return false;
    return true;
  };
  auto send = [&](int side, int messages) {
    SourceConfig& config = pair.source[side][0].config;
    config = SourceConfig();
    config.enabled = true;
    config.slot_choices = {kSlotsPerFlit};
    config.max_messages = pair.source[side][0].accepted_messages + uint64_t(messages);
  };

  int most_retrains = 0, failures = 0, hung = 0, total_retrains = 0;
  double nak_min = 1e9, nak_max = -1e9, resume_min = 1e9, resume_max = -1e9;
  int histogram[8] = {};
  std::string hang;
  try {
    for (size_t index = 0; index < episodes.size(); index++) {
      const Episode& episode = episodes[index];
      for (int lane = 0; lane < kLanes; lane++) {
        pair.phy[0][lane].ack_delay = kDefaultAckDelay + std::max(0, -episode.ack_shift);
        pair.phy[1][lane].ack_delay = kDefaultAckDelay + std::max(0, episode.ack_shift);
      }

      // Quiet link, then the flits ahead of the loss
      pair.run_until([&] { return pair.link_up() && settled(); }, kDeliveryCycles);
      episode_start_ps = pair.now();
      const uint64_t markers_before[kSides] = {markers[0], markers[1]};
      timeline.clear();
      marker_times[0].clear();
      marker_times[1].clear();
      copies.clear();
      naks.clear();
      lost[0] = lost[1] = false;
      acked = false;
      ready_losses = episode.ready_words;
      for (int& count : ready_lost) count = 0;
      if (episode.before) {
        const int32_t first = last_new[0];
        send(0, episode.before);
        pair.run_until([&] { return uint16_t(last_new[0] - first) == uint16_t(episode.before); }, kDeliveryCycles);
        pair.run_cycles(uint64_t(episode.gap));
      }

      // The lost flit and those behind it
      for (int side = 0; side < senders; side++) {
        target[side] = uint16_t(last_new[side] + 1);
        send(side, 1 + episode.after);
      }
      const uint64_t start_cycle = pair.core_cycles(0);
      const bool delivered = pair.run_until(settled, kDeliveryCycles);
      const uint64_t delivery_cycles = pair.core_cycles(0) - start_cycle;

      // Let a late retrain show and its training finish
      uint64_t quiet_from = pair.core_cycles(0);
      uint64_t markers_seen = markers[0];
      pair.run_until(
          [&] {
            if (markers[0] != markers_seen || !pair.link_up()) {
              markers_seen = markers[0];
              quiet_from = pair.core_cycles(0);
            }
            return pair.core_cycles(0) >= quiet_from + kQuietCycles;
          },
          kDeliveryCycles);
      const bool up = pair.link_up();
      const int retrains = int(markers[0] - markers_before[0]);
      const int losses = int(lost[0]) + int(lost[1]);
      target[0] = target[1] = -1;

      // Each resume: B's marker against A's, and B's first NAK of the lost flit
      // after its marker at A against A's first copy after its own
      std::string offsets;
      const size_t resume_count = std::min(marker_times[0].size(), marker_times[1].size());
      for (size_t resume = 0; resume < resume_count; resume++) {
        const uint64_t a_marker = marker_times[0][resume], b_marker = marker_times[1][resume];
        const double offset = double(int64_t(b_marker - a_marker)) / double(kCorePeriod);
        resume_min = std::min(resume_min, offset);
        resume_max = std::max(resume_max, offset);
        offsets += text_of(" [B marker %+.0f", offset);
        auto copy = std::find_if(copies.begin(), copies.end(), [&](uint64_t time) { return time > a_marker; });
        auto nak = std::find_if(naks.begin(), naks.end(), [&](const std::pair<uint64_t, uint64_t>& item) {
          return item.first > b_marker;
        });
        if (copy != copies.end() && nak != naks.end()) {
          const double gap = double(int64_t(nak->second - *copy)) / double(kCorePeriod);
          nak_min = std::min(nak_min, gap);
          nak_max = std::max(nak_max, gap);
          offsets += text_of(", NAK at A %+.0f", gap);
        }
        offsets += "]";
      }
      std::string label =
          text_of("x%d episode %zu: %d ahead with gap %d, %d behind, ack shift %+d lane cycles", width, index,
                  episode.before, episode.gap, episode.after, episode.ack_shift);
      if (variant.ready_loss) label += text_of(", B's first %d rx_ready words lost on each lane", episode.ready_words);
      std::printf("EPISODE %s: %d losses, %d retrains, delivered in %llu cycles%s\n", label.c_str(), losses, retrains,
                  (unsigned long long)delivery_cycles, offsets.c_str());

      most_retrains = std::max(most_retrains, retrains);
      total_retrains += retrains;
      histogram[std::min(retrains, 7)]++;
      const bool ok = losses == senders && delivered && up && retrains <= 2 * losses;
      if (!ok) {
        failures++;
        if (!delivered || !up) hung++;
      }
      if (!ok || retrains > losses)
        for (const std::string& line : timeline) checks.note(line);
      checks.check(ok, "retrains per loss",
                   text_of("stimulus: %s; expected: the loss placed, at most %d retrains, every message delivered "
                           "within %llu cycles and the link up; seen: %d of %d flits lost, %d retrains, %s after %llu "
                           "cycles, link %s",
                           label.c_str(), 2 * senders, (unsigned long long)kDeliveryCycles, losses, senders, retrains,
                           delivered ? "delivered" : "not delivered", (unsigned long long)delivery_cycles,
                           up ? "up" : "not up"));
      if (!delivered || !up) break;
    }
  } catch (const TestAbort& abort) {
    hang = abort.what();
  }
  checks.check(hang.empty(), "no watchdog stop", hang);

  pair.corrupt_hook = nullptr;
  pair.flit_observer = nullptr;
  for (int side = 0; side < kSides; side++) pair.channel[side].word_hook = nullptr;

  uint32_t lt_after[kSides] = {};
  counts_read = counts_read && read_count(pair, 0, CLL_CNT_LT_RETRAINS, &lt_after[0]) &&
                read_count(pair, 1, CLL_CNT_LT_RETRAINS, &lt_after[1]);
  checks.check(counts_read && lt_after[0] - lt_before[0] == uint32_t(total_retrains) &&
                   lt_after[1] - lt_before[1] == uint32_t(total_retrains),
               "one start marker per retrain",
               text_of("A LT_RETRAINS +%u, B +%u, start markers on A's wire in the episodes %d", lt_after[0] - lt_before[0],
                       lt_after[1] - lt_before[1], total_retrains));

  if (variant.ready_loss)
    checks.check(ready_words_lost > 0, "rx_ready words lost",
                 text_of("%llu of B's training words showing rx_ready lost", (unsigned long long)ready_words_lost));

  std::string spread;
  for (int count = 0; count < 8; count++)
    if (histogram[count]) spread += text_of(" %d:%d", count, histogram[count]);
  std::printf("SWEEP %s x%d seed %llu: %zu episodes, %d failed (%d stalled), most retrains in an episode %d, episodes by "
              "retrains%s, B marker minus A marker %.0f to %.0f cycles, B's first NAK at A minus A's first copy %.0f to "
              "%.0f cycles\n",
              variant.name, width, (unsigned long long)seed, episodes.size(), failures, hung, most_retrains,
              spread.c_str(), resume_min, resume_max, nak_min, nak_max);

  write_reg(pair, 0, CLL_REG_REPLAY_LIMIT, CLL_REPLAY_LIMIT_RESET);
  write_reg(pair, 0, CLL_REG_RENAK_INTERVAL, CLL_RENAK_INTERVAL_RESET);
  write_reg(pair, 1, CLL_REG_REPLAY_LIMIT, CLL_REPLAY_LIMIT_RESET);
  write_reg(pair, 1, CLL_REG_RENAK_INTERVAL, CLL_RENAK_INTERVAL_RESET);
  if (hang.empty() && hung == 0) pair.drain(300000);
  pair.finish();
  return 0;
}

}  // namespace tb

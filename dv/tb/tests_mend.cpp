// Replay limit of zero after one lost flit, and a channel's open flit behind words with no kept slot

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

double cycles_of(uint64_t ps) { return double(ps) / double(kCorePeriod); }

struct Counts {
  bool valid = false;
  uint32_t retrains = 0, limit_hits = 0, replays = 0;
};

Counts read_counts(LinkPair& pair, int side) {
  Counts counts;
  counts.valid = read_count(pair, side, CLL_CNT_LT_RETRAINS, &counts.retrains) &&
                 read_count(pair, side, CLL_CNT_TX_REPLAY_LIMIT, &counts.limit_hits) &&
                 read_count(pair, side, CLL_CNT_TX_REPLAY_FLITS, &counts.replays);
  return counts;
}

// Retrains that one lost flit may cost at REPLAY_LIMIT 0. Its counted resend
// starts one, and we allow two more in case the go-back-N after a resume counts
// again. More than that means each retrain is starting the next.
constexpr uint32_t kRetrainBound = 3;

constexpr uint16_t kLostSeq = 20;
constexpr int kMessages = 100;

}  // namespace

// A's REPLAY_LIMIT is 0, with RENAK_INTERVAL 0 as well when renak_off. A sends
// 100 messages under backlog and new data flit 20 reaches B uncorrectable once.
int test_replay_limit_zero(Checks& checks, uint64_t seed, bool trace, bool renak_off) {
  const std::string name = renak_off ? "replay_limit_zero_renak_off" : "replay_limit_zero";
  PairOptions options = cases::options(seed, trace, name);
  LinkPair pair(checks, options);
  if (!bring_up(pair, "training")) return 1;
  const int width = pair.monitor[0].width();

  // A few messages from B first, so the B->A direction carries traffic too
  pair.source[1][0].config = SourceConfig();
  pair.source[1][0].config.enabled = true;
  pair.source[1][0].config.max_messages = 4;
  pair.set_ready_prob(1.0);
  pair.run_until([&] { return pair.board[1][0].delivered >= 4; }, 20000);

  uint32_t limit = 1, interval = 1;
  bool written = write_reg(pair, 0, CLL_REG_REPLAY_LIMIT, 0) && read_reg(pair, 0, CLL_REG_REPLAY_LIMIT, &limit);
  if (renak_off) written = write_reg(pair, 0, CLL_REG_RENAK_INTERVAL, 0) && written;
  written = read_reg(pair, 0, CLL_REG_RENAK_INTERVAL, &interval) && written;
  const std::string stimulus =
      text_of("x%d, A REPLAY_LIMIT %u and RENAK_INTERVAL %u, other registers at reset on both ends, %d messages "
              "from A under backlog, new data flit %u uncorrectable once at B",
              width, limit, interval, kMessages, kLostSeq);
  checks.check(written && limit == 0 && interval == (renak_off ? 0u : uint32_t(CLL_RENAK_INTERVAL_RESET)),
               "registers at A", stimulus);

  const Counts before[kSides] = {read_counts(pair, 0), read_counts(pair, 1)};
  const uint64_t trainings[kSides] = {pair.monitor[0].trainings, pair.monitor[1].trainings};

  // Flit 20 lost once; every later copy of it is counted on A's wire
  uint64_t new_flits = 0, lost_at = 0, lost_order = 0;
  int resends = 0;
  uint64_t first_resend = 0;
  pair.corrupt_hook = [&](const FlitInfo& info) {
    if (info.side != 0 || !info.lcw.is_data) return false;
    if (info.is_new) new_flits++;
    if (info.lcw.seq != kLostSeq) return false;
    if (!lost_at && info.is_new) {
      lost_at = info.time;
      lost_order = new_flits;
      return true;
    }
    if (lost_at) {
      resends++;
      if (!first_resend) first_resend = info.time;
    }
    return false;
  };

  // A's messages over its channels, 1 to 16 slots each
  for (int vc = 0; vc < kChannels; vc++) {
    SourceConfig& config = pair.source[0][vc].config;
    config = SourceConfig();
    config.enabled = true;
    config.max_messages = uint64_t(kMessages / kChannels + (vc < kMessages % kChannels));
  }
  pair.set_ready_prob(1.0);

  auto accepted = [&] {
    uint64_t total = 0;
    for (int vc = 0; vc < kChannels; vc++) total += pair.source[0][vc].accepted_messages;
    return total;
  };
  auto settled = [&] {
    if (accepted() < uint64_t(kMessages)) return false;
    for (int vc = 0; vc < kChannels; vc++)
      if (pair.source[0][vc].busy() || pair.board[0][vc].outstanding() > 0) return false;
    return true;
  };

  // Only the harness's cycle watchdog ends a run that stops moving
  const uint64_t start = pair.now();
  std::string hang;
  bool done = false;
  try {
    done = pair.run_until(settled, 4 * options.watchdog_cycles);
  } catch (const TestAbort& abort) {
    hang = abort.what();
  }
  pair.options.watchdog_cycles = UINT64_MAX;
  const double elapsed = cycles_of(pair.now() - start);
  pair.corrupt_hook = nullptr;

  uint64_t delivered = 0, outstanding = 0;
  for (int vc = 0; vc < kChannels; vc++) {
    delivered += pair.board[0][vc].delivered;
    outstanding += pair.board[0][vc].outstanding();
  }
  const Counts after[kSides] = {read_counts(pair, 0), read_counts(pair, 1)};
  const uint32_t retrains_a = after[0].retrains - before[0].retrains;
  const uint32_t retrains_b = after[1].retrains - before[1].retrains;
  // A training shows on a direction's lanes once flits follow it, so we take the larger count
  const uint64_t wire_trainings =
      std::max(pair.monitor[0].trainings - trainings[0], pair.monitor[1].trainings - trainings[1]);
  const std::string seen =
      text_of("%llu of %d messages accepted, %llu delivered, %llu missing after %.0f core cycles%s%s; A retrained %u "
              "times (LT_RETRAINS), B %u, %llu trainings on the wire, A TX_REPLAY_LIMIT +%u, TX_REPLAY_FLITS +%u, "
              "%d copies of flit %u on A's lanes after the loss",
              (unsigned long long)accepted(), kMessages, (unsigned long long)delivered,
              (unsigned long long)outstanding, elapsed, hang.empty() ? "" : ", ", hang.c_str(), retrains_a,
              retrains_b, (unsigned long long)wire_trainings, after[0].limit_hits - before[0].limit_hits,
              after[0].replays - before[0].replays, resends, kLostSeq);
  std::printf("MEASURED %s x%d: %s\n", name.c_str(), width, seen.c_str());

  checks.check(lost_at && lost_order == kLostSeq + 1, "flit lost once",
               text_of("new data flit %u was new data flit %llu of A counted from 1, and failed at B", kLostSeq,
                       (unsigned long long)lost_order));
  checks.check(done && hang.empty() && outstanding == 0,
               "every message delivered and the link moving",
               "stimulus: " + stimulus + "; expected: all " + std::to_string(kMessages) +
                   " messages delivered exactly once in order before the cycle watchdog (" +
                   std::to_string(options.watchdog_cycles) + " cycles without a transfer); seen: " + seen);
  checks.check(resends >= 1, "flit resent on the wire",
               text_of("expected at least one copy of flit %u on A's lanes after the loss; seen %d", kLostSeq,
                       resends));
  checks.check(after[0].valid && after[1].valid && retrains_a >= 1 && retrains_a <= kRetrainBound &&
                   wire_trainings <= kRetrainBound,
               "retrains bounded",
               text_of("expected 1 to %u retrains of A for one lost flit, since a counted resend at count 0 "
                       "starts a retrain; seen: ",
                       kRetrainBound) +
                   seen);
  checks.check(after[0].limit_hits - before[0].limit_hits >= 1, "replay limit reached",
               text_of("A TX_REPLAY_LIMIT +%u, expected at least 1 with REPLAY_LIMIT 0",
                       after[0].limit_hits - before[0].limit_hits));

  // A hung run gets no drain, which would only run on without the watchdog
  if (done && hang.empty()) pair.drain(300000);
  pair.finish();
  return 0;
}

namespace {

// Transmit bound on channel 0's flit once it is eligible, in core cycles at
// the trained width. One round robin turn lets at most NUM_VC - 1 other
// flits go first, and the one on offer is taken within a flit time, so the
// flit is taken within NUM_VC flit times. It then waits behind at most
// TX_LOOP_WORDS plus one flit of lane words per lane (Flit issue). The
// specification gives no latency from the flit mux to the PHY port, so we
// allow 24 core cycles for it and for clock phase, a margin.
constexpr double kPipelineMargin = 24.0;

struct WireBound {
  double turn, queue, total;
};

WireBound wire_bound(int width) {
  const double flit = cycles_of(flit_time_ps(width));
  const int loop_words = kLanes == 2 ? 8 : 6;
  const int flit_words = cll_ref::kSegments / std::max(width, 1);
  WireBound bound;
  bound.turn = double(kChannels) * flit;
  bound.queue = double(loop_words + flit_words) * cycles_of(kLanePeriod);
  bound.total = bound.turn + bound.queue + kPipelineMargin;
  return bound;
}

// Receive bound: the requirements' 12 core cycles from the last lane word of a
// clean flit to its first message word, and 4 cycles of margin for clock phase
constexpr double kReceiveCycles = 12.0 + 4.0;

// A's channels other than 0 stay backlogged with 16-slot messages in whole words
void backlog_others(LinkPair& pair) {
  for (int vc = 1; vc < kChannels; vc++) {
    SourceConfig& config = pair.source[0][vc].config;
    config = SourceConfig();
    config.enabled = true;
    config.slot_choices = {16};
  }
  pair.set_ready_prob(1.0);
}

// Slots each other channel takes before channel 0's message, two flit buffers
constexpr int kBacklogSlots = 2 * cll_ref::kSlots;

// Channel 0 of A on the wire: slots sent in new data flits from a given time
struct ChannelWatch {
  uint64_t from = 0;
  int slots = 0;
  uint64_t first_time = 0;  // ps, first lane word of the first such flit
  uint64_t received = 0;    // ps, its last lane word at B
  uint64_t other_flits = 0;  // before the first one
  uint64_t short_flits = 0;  // of those, with fewer than 14 slots
  uint64_t idle_flits = 0;   // before the first one

  void flit(const FlitInfo& info, uint64_t arrival) {
    if (info.side != 0 || !from || info.first_time < from) return;
    if (!info.lcw.is_data && !first_time) idle_flits++;
    if (!info.is_new) return;
    if (info.lcw.slot_vc != 0 || info.lcw.slot_count == 0) {
      if (!first_time) {
        other_flits++;
        if (info.lcw.slot_count < cll_ref::kSlots) short_flits++;
      }
      return;
    }
    if (!first_time) {
      first_time = info.first_time;
      received = arrival;
    }
    slots += info.lcw.slot_count;
  }
};

}  // namespace

// A's channel 0 takes one word of 2 kept slots with TLAST and then a word with no
// kept slot and no TLAST in every cycle, while the other channels are backlogged.
// The idle mode offers no word after the message instead, as a baseline for the
// same bound. The open mode sends 6 kept slots over two words without TLAST,
// 2,000 such words and a closing word with no kept slot and TLAST.
//
// The other channels start their backlog from whole credit just before channel
// 0's message. In steady state at x8 three channels cannot keep the link full.
// Each gets RX_VC_SLOTS (512) slots per credit loop, and 1,536 slots last the
// link 110 flits (158 cycles), while the loop is longer than the 161 cycles
// from a flit's issue to the answering flit (Resend filter). Flits then go
// short, idle flits appear, and a flit that is not eligible is still granted
// when no channel has an eligible one, so a packer that holds the flit back
// behind null words would pass. From whole credit less two flits, 3 x 484
// slots (104 flits, 150 cycles at x8) stay backlogged after channel 0's word,
// well past the bound, and more at the other widths.
int test_null_words(Checks& checks, uint64_t seed, bool trace, NullWords mode) {
  const bool open_message = mode == NullWords::kOpen;
  const std::string name = open_message              ? "null_words_open"
                           : mode == NullWords::kIdle ? "null_words_idle"
                                                      : "null_words_flit";
  PairOptions options = cases::options(seed, trace, name);
  LinkPair pair(checks, options);
  if (!bring_up(pair, "training")) return 1;
  const int width = pair.monitor[0].width();
  pair.source[1][0].config = SourceConfig();
  pair.source[1][0].config.enabled = true;
  pair.source[1][0].config.valid_prob = 0.05;
  pair.set_ready_prob(1.0);
  pair.run_cycles(3000);

  // Backlog from whole credit, two flits of slots on each other channel
  uint64_t start_slots[kChannels] = {};
  for (int vc = 1; vc < kChannels; vc++) start_slots[vc] = pair.source[0][vc].accepted_slots;
  backlog_others(pair);
  const bool backlogged = pair.run_until(
      [&] {
        for (int vc = 1; vc < kChannels; vc++)
          if (pair.source[0][vc].accepted_slots < start_slots[vc] + kBacklogSlots) return false;
        return true;
      },
      2000);
  checks.check(backlogged, "other channels backlogged",
               text_of("A channels 1 to %d each take %d slots from whole credit", kChannels - 1, kBacklogSlots));
  const std::string backlog_text =
      text_of("A channels 1 to %d backlogged with 16-slot messages in whole words from whole credit, channel 0's "
              "first word offered once each has taken %d slots",
              kChannels - 1, kBacklogSlots);

  // Channel 0's port at each core edge, to show that a word was taken in every cycle
  struct Edge {
    uint64_t time;
    bool valid, ready;
  };
  std::vector<Edge> edges;
  pair.slave_observer = [&](int side, int vc, bool valid, bool ready, int, uint64_t time) {
    if (side == 0 && vc == 0) edges.push_back({time, valid, ready});
  };
  auto words_missed = [&](uint64_t after, uint64_t until, uint64_t* seen) {
    uint64_t missed = 0;
    *seen = 0;
    for (const Edge& edge : edges) {
      if (edge.time <= after || edge.time >= until) continue;
      (*seen)++;
      if (!edge.valid || !edge.ready) missed++;
    }
    return missed;
  };

  ChannelWatch watch;
  pair.flit_observer = [&](const FlitInfo& info, bool, uint64_t received) { watch.flit(info, received); };
  const WireBound bound = wire_bound(width);
  const std::string bound_text =
      text_of("%.1f cycles (NUM_VC %d flit times %.1f, lane queue %.1f, margin %.0f) at x%d", bound.total, kChannels,
              bound.turn, bound.queue, kPipelineMargin, width);

  Source& source = pair.source[0][0];
  SourceConfig& config = source.config;
  config = SourceConfig();
  config.enabled = true;
  config.max_messages = source.accepted_messages + 1;
  constexpr int kPauseWords = 2000;
  if (open_message) {
    config.slot_choices = {6};
    config.empty_last_prob = 1.0;
    config.empty_last_pause_min = kPauseWords;
    config.empty_last_pause_max = kPauseWords;
    config.pause_null_words = true;
  } else {
    config.slot_choices = {2};
  }
  Sink& port = pair.sink[1][0];
  ChannelScoreboard& board = pair.board[0][0];
  const uint64_t delivered_before = board.delivered;

  if (!open_message) {
    // Null words from the cycle after the message's only word is taken. The
    // source offers its next word in the step that takes the last one, so they
    // are set up while the message word is still on offer.
    bool offered = pair.run_until([&] { return source.valid(); }, 20000);
    if (mode == NullWords::kFlit) config.null_words = 1 << 30;
    bool accepted = offered && pair.run_until([&] { return source.accepted_messages >= config.max_messages; }, 20000);
    const uint64_t taken = accepted ? board.sent.back().first_time : 0;
    watch.from = taken;
    watch.other_flits = 0;
    const std::string stimulus =
        text_of("x%d, %s, channel 0 a 2-slot message in one word with TLAST and then %s", width,
                backlog_text.c_str(),
                mode == NullWords::kFlit ? "TVALID 1, TKEEP 0, TLAST 0 in every cycle" : "TVALID low");
    checks.check(accepted && board.sent.back().bytes.size() == 2 * kSlotBytes, "2-slot message taken", stimulus);

    constexpr uint64_t kWaitCycles = 20000;
    uint64_t delivered_at = 0;
    pair.run_until(
        [&] {
          if (board.delivered > delivered_before) delivered_at = pair.now();
          return delivered_at != 0;
        },
        kWaitCycles);
    const uint64_t null_words = source.accepted_beats;
    const double wire = watch.first_time ? cycles_of(watch.first_time - taken) : -1.0;
    const double arrival = watch.first_time ? cycles_of(watch.received - taken) : -1.0;
    const double delivery = delivered_at ? cycles_of(delivered_at - taken) : -1.0;
    std::printf("MEASURED %s x%d: channel 0 flit on A's lanes %.1f cycles after its word, at B %.1f, delivered "
                "%.1f, %llu other new data flits before it (%llu short) and %llu idle flits\n",
                name.c_str(), width, wire, arrival, delivery, (unsigned long long)watch.other_flits,
                (unsigned long long)watch.short_flits, (unsigned long long)watch.idle_flits);

    // A word with no kept slot needs no credit or room, so TREADY stays high
    if (mode == NullWords::kFlit) {
      uint64_t seen_edges = 0;
      const uint64_t missed = words_missed(taken, watch.first_time ? watch.first_time : pair.now(), &seen_edges);
      checks.check(accepted && seen_edges > 0 && missed == 0, "a null word taken in every cycle",
                   text_of("expected channel 0 of A to take a word with no kept slot at every core edge from the "
                           "message word to its flit's first lane word; seen %llu of %llu edges without one",
                           (unsigned long long)missed, (unsigned long long)seen_edges));
    }

    const std::string seen =
        watch.first_time
            ? text_of("first lane word of its flit %.1f core cycles after the word was taken", wire)
            : text_of("no flit of channel 0 on A's lanes within %llu cycles, %llu other new data flits sent",
                      (unsigned long long)kWaitCycles, (unsigned long long)watch.other_flits);
    checks.check(watch.first_time && wire <= bound.total, "flit sent within one turn",
                 "stimulus: " + stimulus + "; expected: on A's lanes within " + bound_text + "; seen: " + seen);
    const double delivery_bound = arrival + kReceiveCycles;
    checks.check(delivered_at && watch.first_time && delivery <= delivery_bound, "message delivered",
                 text_of("expected at B's channel 0 port within %.0f cycles of its flit's last lane word reaching "
                         "B; seen %s",
                         kReceiveCycles,
                         delivered_at ? text_of("%.1f cycles after the word was taken, bound %.1f", delivery,
                                                delivery_bound).c_str()
                                      : text_of("not delivered within %llu cycles", (unsigned long long)kWaitCycles)
                                            .c_str()));
    checks.note(text_of("%llu words taken on channel 0 in all", (unsigned long long)null_words));
    config.null_words = 0;
  } else {
    // The first null word is taken in the cycle after the second message word
    uint64_t second_word = 0;
    uint64_t beats = source.accepted_beats;
    bool started = pair.run_until(
        [&] {
          if (!second_word && source.accepted_beats >= beats + 2) second_word = pair.now();
          return second_word && source.accepted_beats >= beats + 3;
        },
        20000);
    const uint64_t first_null = pair.now();
    watch.from = board.sent.empty() ? 0 : board.sent.back().first_time;
    const std::string stimulus =
        text_of("x%d, %s, channel 0 6 kept slots in two words without TLAST, then %d words with TVALID 1, TKEEP "
                "0, TLAST 0, then one with TLAST",
                width, backlog_text.c_str(), kPauseWords);
    checks.check(started, "open message taken", stimulus);

    // Slots 1 to 5 go out, slot 6 is held until the closing word. B's port
    // delivers a word once four slots have arrived.
    constexpr int kSentSlots = 5;
    uint64_t five_sent = 0, first_word_at = 0;
    auto pause_left = [&] { return source.busy() && board.sent.size() && !board.sent.back().complete; };
    pair.run_until(
        [&] {
          if (!five_sent && watch.slots >= kSentSlots) five_sent = pair.now();
          if (!first_word_at && port.message.size() >= size_t(kAxisSlots * kSlotBytes)) first_word_at = pair.now();
          return (five_sent && first_word_at) || !pause_left();
        },
        kPauseWords + 1000);
    const uint64_t null_end = first_null + uint64_t(kPauseWords) * kCorePeriod;
    const double wire = watch.first_time ? (double(watch.first_time) - double(first_null)) / double(kCorePeriod) : -1.0;
    const double word = first_word_at ? cycles_of(first_word_at - first_null) : -1.0;
    std::printf("MEASURED %s x%d: first channel 0 flit on A's lanes %.1f cycles after the first null word, %d slots "
                "by then, first word at B %.1f cycles, %llu other new data flits before it (%llu short) and %llu "
                "idle flits\n",
                name.c_str(), width, wire, watch.slots, word, (unsigned long long)watch.other_flits,
                (unsigned long long)watch.short_flits, (unsigned long long)watch.idle_flits);

    // The held sixth slot needs no credit or room until its TLAST word
    uint64_t seen_edges = 0;
    const uint64_t missed =
        words_missed(second_word, watch.first_time ? watch.first_time : pair.now(), &seen_edges);
    checks.check(started && seen_edges > 0 && missed == 0, "a null word taken in every cycle",
                 text_of("expected channel 0 of A to take a word with no kept slot at every core edge from the "
                         "second message word to the first lane word of its flit; seen %llu of %llu edges without "
                         "one",
                         (unsigned long long)missed, (unsigned long long)seen_edges));

    const std::string seen =
        watch.first_time
            ? text_of("first lane word of its flit %.1f cycles after the first null word, %d slots of channel 0 "
                      "sent before the null words ended",
                      wire, watch.slots)
            : text_of("no flit of channel 0 on A's lanes in the %d null words, %llu other new data flits sent",
                      kPauseWords, (unsigned long long)watch.other_flits);
    checks.check(watch.first_time && wire <= bound.total && five_sent && five_sent < null_end,
                 "first slots sent within one turn",
                 "stimulus: " + stimulus + "; expected: slots 1 to 5 on A's lanes within " + bound_text +
                     " of the first null word; seen: " + seen);
    const double word_bound = (double(watch.received) - double(first_null)) / double(kCorePeriod) + kReceiveCycles;
    checks.check(watch.first_time && first_word_at && word <= word_bound && first_word_at < null_end,
                 "first word delivered",
                 text_of("expected B's channel 0 port to offer slots 1 to 4 within %.0f cycles of their flit's last "
                         "lane word reaching B; seen %s",
                         kReceiveCycles,
                         first_word_at ? text_of("%.1f cycles after the first null word, bound %.1f", word,
                                                 word_bound).c_str()
                                       : "no word before the null words ended"));

    // The closing word ends the message, which arrives whole
    bool closed = pair.run_until([&] { return board.delivered > delivered_before; }, kPauseWords + 20000);
    checks.check(closed && board.delivered == delivered_before + 1 && board.errors == 0, "message completes",
                 text_of("6-slot message delivered %s after the closing word, %llu scoreboard errors",
                         closed ? "intact" : "not", (unsigned long long)board.errors));
  }

  pair.flit_observer = nullptr;
  pair.slave_observer = nullptr;
  pair.drain(300000);
  pair.finish();
  return 0;
}

}  // namespace tb

// Replay limit 0 with the re-NAK off, and a NAKed number held across the resume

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
  char text[700];
  va_list args;
  va_start(args, format);
  std::vsnprintf(text, sizeof(text), format, args);
  va_end(args);
  return text;
}

struct Counts {
  bool valid = false;
  uint32_t retrains = 0, limit_hits = 0, replays = 0, timeouts = 0, naks_received = 0, naks_sent = 0, renaks = 0;
};

Counts read_counts(LinkPair& pair, int side) {
  Counts counts;
  counts.valid = read_count(pair, side, CLL_CNT_LT_RETRAINS, &counts.retrains) &&
                 read_count(pair, side, CLL_CNT_TX_REPLAY_LIMIT, &counts.limit_hits) &&
                 read_count(pair, side, CLL_CNT_TX_REPLAY_FLITS, &counts.replays) &&
                 read_count(pair, side, CLL_CNT_TX_REPLAY_TIMEOUTS, &counts.timeouts) &&
                 read_count(pair, side, CLL_CNT_TX_NAKS_RECEIVED, &counts.naks_received) &&
                 read_count(pair, side, CLL_CNT_RX_NAKS_SENT, &counts.naks_sent) &&
                 read_count(pair, side, CLL_CNT_RX_RENAKS, &counts.renaks);
  return counts;
}

Counts delta(const Counts& after, const Counts& before) {
  Counts counts;
  counts.valid = after.valid && before.valid;
  counts.retrains = after.retrains - before.retrains;
  counts.limit_hits = after.limit_hits - before.limit_hits;
  counts.replays = after.replays - before.replays;
  counts.timeouts = after.timeouts - before.timeouts;
  counts.naks_received = after.naks_received - before.naks_received;
  counts.naks_sent = after.naks_sent - before.naks_sent;
  counts.renaks = after.renaks - before.renaks;
  return counts;
}

constexpr uint16_t kFirstLost = 20;
constexpr int kLostNew = 2;  // new data flits 20 and 21
constexpr int kMessages = 100;

// Besides the count of retrains, every message must arrive within this many
// core cycles of the first one. A retrain with its resume takes about 600
// cycles and the replay timer 1,024 at reset, so the bound leaves room for
// some 30 retrains.
constexpr uint64_t kProgressCycles = 20000;

bool lost_number(uint16_t seq) { return uint16_t(seq - kFirstLost) < kLostNew; }

}  // namespace

// A's REPLAY_LIMIT and RENAK_INTERVAL are 0. A sends 100 messages under backlog
// and new data flits 20 and 21 reach B uncorrectable. Then, by variant:
//  resend: the first copy of 20 after a resume is lost at B as well, in each of
//          the first resumes_lost resumes that send one, so B holds 20 NAKed
//          through the next resume
//  nak:    every selective NAK of 20 or 21 from B is lost before the first
//          retrain, which the replay timer then starts, or with partner_retrain
//          a retrain_req written at B 100 cycles after the first NAK is lost
// renak_a leaves A's RENAK_INTERVAL at its reset value. renak_b also sets B's
// RENAK_INTERVAL to 0, and both sets B's REPLAY_LIMIT to 0 as well, sends 100
// messages from B and loses B's new data flit 20 at A.
int test_limit_resume(Checks& checks, uint64_t seed, bool trace, const LimitResume& variant) {
  PairOptions options = cases::options(seed, trace, variant.name);
  LinkPair pair(checks, options);
  if (!bring_up(pair, "training")) return 1;
  const int width = pair.monitor[0].width();
  const Status status_before[kSides] = {read_status(pair, 0), read_status(pair, 1)};

  // A few messages from B first, so the B->A direction has carried traffic
  pair.source[1][0].config = SourceConfig();
  pair.source[1][0].config.enabled = true;
  pair.source[1][0].config.max_messages = 4;
  pair.set_ready_prob(1.0);
  pair.run_until([&] { return pair.board[1][0].delivered >= 4; }, 20000);

  // Registers
  bool written = write_reg(pair, 0, CLL_REG_REPLAY_LIMIT, 0);
  if (!variant.renak_a) written = write_reg(pair, 0, CLL_REG_RENAK_INTERVAL, 0) && written;
  if (variant.renak_b || variant.both) written = write_reg(pair, 1, CLL_REG_RENAK_INTERVAL, 0) && written;
  if (variant.both) written = write_reg(pair, 1, CLL_REG_REPLAY_LIMIT, 0) && written;
  uint32_t limit[kSides] = {1, 1}, interval[kSides] = {1, 1};
  for (int side = 0; side < kSides; side++)
    written = read_reg(pair, side, CLL_REG_REPLAY_LIMIT, &limit[side]) &&
              read_reg(pair, side, CLL_REG_RENAK_INTERVAL, &interval[side]) && written;
  const bool b_limit_zero = variant.both;
  const bool b_renak_off = variant.renak_b || variant.both;
  const std::string stimulus = text_of(
      "x%d, A REPLAY_LIMIT %u RENAK_INTERVAL %u, B REPLAY_LIMIT %u RENAK_INTERVAL %u, %d messages from A%s under "
      "backlog, A's new data flits %u and %u uncorrectable at B%s%s%s",
      width, limit[0], interval[0], limit[1], interval[1], kMessages, variant.both ? " and from B" : "", kFirstLost,
      kFirstLost + 1, variant.both ? ", B's new data flit 20 uncorrectable at A" : "",
      variant.resumes_lost ? text_of(", the first copy of %u after a resume lost at B in the first %d resumes that "
                                     "send one",
                                     kFirstLost, variant.resumes_lost)
                                 .c_str()
                           : ", every selective NAK of 20 or 21 from B lost before the first retrain",
      variant.partner_retrain ? ", retrain_req written at B 100 cycles after the first NAK is lost" : "");
  checks.check(written && limit[0] == 0 && (interval[0] == 0) == !variant.renak_a && (limit[1] == 0) == b_limit_zero &&
                   (interval[1] == 0) == b_renak_off,
               "registers", stimulus);

  const Counts before[kSides] = {read_counts(pair, 0), read_counts(pair, 1)};
  const uint64_t trainings[kSides] = {pair.monitor[0].trainings, pair.monitor[1].trainings};
  const uint64_t start_ps = pair.now();
  auto cycle = [&](uint64_t ps) { return double(ps - start_ps) / double(kCorePeriod); };

  // Timeline, core cycles from the first message
  std::vector<std::string> timeline;
  auto event = [&](uint64_t ps, const std::string& text) {
    if (timeline.size() < 100) timeline.push_back(text_of("%8.0f %s", cycle(ps), text.c_str()));
  };

  // A's entries to active that retrain again before any copy of 20 leaves,
  // while B's ack has not yet covered 20
  int empty_periods = 0;
  bool copy_since_marker = true, acked = false;
  auto a_marker = [&] {
    if (!copy_since_marker && !acked) empty_periods++;
    copy_since_marker = false;
  };

  // Losses on the wire
  int lost_new[kSides] = {};
  int copies_after_loss = 0, resends_lost = 0;
  uint64_t nak_lost_at = 0;
  uint64_t resume_seen = 0;  // resumes on A's wire whose first copy of 20 has been judged
  pair.corrupt_hook = [&](const FlitInfo& info) {
    const int side = info.side;
    const uint64_t resumes = pair.monitor[side].trainings - trainings[side];
    if (info.lcw.is_data && lost_number(info.lcw.seq) && info.is_new) {
      if (side == 0 || (variant.both && info.lcw.seq == kFirstLost)) {
        lost_new[side]++;
        return true;
      }
      return false;
    }
    if (side == 0 && info.lcw.is_data && info.lcw.seq == kFirstLost && lost_new[0]) {
      copies_after_loss++;
      if (resumes > resume_seen && resends_lost < variant.resumes_lost) {
        resume_seen = resumes;
        resends_lost++;
        return true;
      }
      return false;
    }
    if (side == 1 && !variant.resumes_lost && resumes == 0 && info.lcw.nak_seq != info.lcw.ack &&
        !info.lcw.nak_gbn && lost_number(info.lcw.nak_seq)) {
      if (!nak_lost_at) nak_lost_at = info.time;
      return true;
    }
    return false;
  };

  pair.flit_observer = [&](const FlitInfo& info, bool corrupted, uint64_t received) {
    const char* lost = corrupted ? ", lost" : "";
    if (info.side == 0 && info.lcw.is_data && info.lcw.seq == kFirstLost) copy_since_marker = true;
    if (info.side == 1 && !corrupted && uint16_t(info.lcw.ack - kFirstLost) < 512) acked = true;
    if (info.side == 0 && info.lcw.is_data && lost_number(info.lcw.seq))
      event(info.time, text_of("A sends %s flit %u%s, at B in cycle %.0f", info.is_new ? "new" : "resent",
                               info.lcw.seq, lost, cycle(received)));
    if (info.side == 1 && info.lcw.nak_seq != info.lcw.ack && uint16_t(info.lcw.nak_seq - kFirstLost) < 4)
      event(info.time, text_of("B sends %s NAK %u (ack %u)%s, at A in cycle %.0f", info.lcw.nak_gbn ? "go-back-N" : "a",
                               info.lcw.nak_seq, info.lcw.ack, lost, cycle(received)));
    if (variant.both && info.side == 1 && info.lcw.is_data && info.lcw.seq == kFirstLost)
      event(info.time, text_of("B sends %s flit %u%s, at A in cycle %.0f", info.is_new ? "new" : "resent",
                               info.lcw.seq, lost, cycle(received)));
    if (variant.both && info.side == 0 && info.lcw.nak_seq != info.lcw.ack && info.lcw.nak_seq == kFirstLost)
      event(info.time, text_of("A sends %s NAK %u (ack %u)%s, at B in cycle %.0f",
                               info.lcw.nak_gbn ? "go-back-N" : "a", info.lcw.nak_seq, info.lcw.ack, lost,
                               cycle(received)));
  };

  // A's messages over its channels, and B's in the variant with both ends at limit 0
  for (int side = 0; side < kSides; side++)
    for (int vc = 0; vc < kChannels; vc++) {
      SourceConfig& config = pair.source[side][vc].config;
      config = SourceConfig();
      config.enabled = side == 0 || variant.both;
      config.max_messages = uint64_t(kMessages / kChannels + (vc < kMessages % kChannels));
      if (side) config.max_messages += pair.source[side][vc].accepted_messages;
    }
  pair.set_ready_prob(1.0);
  const int senders = variant.both ? 2 : 1;
  uint64_t delivered_before = 0;
  for (int side = 0; side < senders; side++)
    for (int vc = 0; vc < kChannels; vc++) delivered_before += pair.board[side][vc].delivered;

  auto settled = [&] {
    for (int side = 0; side < senders; side++)
      for (int vc = 0; vc < kChannels; vc++)
        if (pair.source[side][vc].accepted_messages < pair.source[side][vc].config.max_messages ||
            pair.source[side][vc].busy() || pair.board[side][vc].outstanding() > 0)
          return false;
    return true;
  };

  // Flit streams stopping and starting on each direction's wire
  bool flowing[kSides] = {true, true};
  auto watch = [&] {
    for (int side = 0; side < kSides; side++)
      if (pair.monitor[side].in_flits() != flowing[side]) {
        flowing[side] = !flowing[side];
        event(pair.now(), text_of("%s's flits %s", side_name(side).c_str(),
                                  flowing[side] ? "resume after training" : "stop, training"));
      }
    return settled();
  };

  // Start markers on each direction's lane 0: one for each entry to active,
  // whether or not a flit follows before the next retrain
  uint64_t markers[kSides] = {};
  bool in_marker[kSides] = {};
  for (int side = 0; side < kSides; side++)
    pair.channel[side].word_hook = [&, side](int lane, const LaneWord& word, uint64_t now) {
      if (lane != 0) return false;
      cll_ref::TsWord ts;
      const bool start = cll_ref::ts_parse(word.data(), &ts) && ts.type == 3;
      if (start && !in_marker[side]) {
        markers[side]++;
        if (side == 0 && lost_new[0]) a_marker();
        event(now, text_of("%s starts its marker", side_name(side).c_str()));
      }
      in_marker[side] = start;
      return false;
    };

  std::string hang;
  bool done = false;
  const uint64_t end_cycle = pair.core_cycles(0) + kProgressCycles;
  bool requested = false;
  try {
    if (variant.partner_retrain) {
      pair.run_until([&] { return watch() || (nak_lost_at && cycle(pair.now()) >= cycle(nak_lost_at) + 100); },
                     kProgressCycles);
      requested = nak_lost_at && write_reg(pair, 1, CLL_REG_CONTROL,
                                           CLL_CONTROL_LINK_ENABLE_MASK | CLL_CONTROL_RETRAIN_MASK, 0x1);
      event(pair.now(), requested ? "retrain_req written at B" : "retrain_req not written");
    }
    if (pair.core_cycles(0) < end_cycle) done = pair.run_until(watch, end_cycle - pair.core_cycles(0));
  } catch (const TestAbort& abort) {
    hang = abort.what();
  }
  const double elapsed = cycle(pair.now());
  pair.corrupt_hook = nullptr;

  uint64_t delivered = 0, outstanding = 0;
  for (int side = 0; side < senders; side++)
    for (int vc = 0; vc < kChannels; vc++) {
      delivered += pair.board[side][vc].delivered;
      outstanding += pair.board[side][vc].outstanding();
    }

  // A retrain started just before delivery completed shows on the wire only
  // later, so we watch a while longer and let any training finish
  if (done) {
    const uint64_t quiet_end = pair.core_cycles(0) + 3000;
    pair.run_until([&] { return watch() && pair.core_cycles(0) >= quiet_end; }, 3000);
    pair.run_until([&] { return watch() && pair.link_up(); }, 20000);
  }
  pair.flit_observer = nullptr;
  for (int side = 0; side < kSides; side++) pair.channel[side].word_hook = nullptr;
  const Status status[kSides] = {read_status(pair, 0), read_status(pair, 1)};
  const Counts counts[kSides] = {delta(read_counts(pair, 0), before[0]), delta(read_counts(pair, 1), before[1])};
  const uint64_t wire_trainings[kSides] = {pair.monitor[0].trainings - trainings[0],
                                           pair.monitor[1].trainings - trainings[1]};

  for (const std::string& line : timeline) checks.note(line);
  const std::string seen = text_of(
      "%llu of %d messages delivered, %llu missing after %.0f core cycles%s%s; A LT_RETRAINS +%u, TX_REPLAY_LIMIT "
      "+%u, TX_REPLAY_TIMEOUTS +%u, TX_NAKS_RECEIVED +%u, TX_REPLAY_FLITS +%u; B LT_RETRAINS +%u, TX_REPLAY_LIMIT "
      "+%u, RX_NAKS_SENT +%u, RX_RENAKS +%u; start markers A->B %llu, B->A %llu, flits resumed after %llu and "
      "%llu of them; %d copies of flit %u after its loss, %d of them lost",
      (unsigned long long)(delivered - delivered_before), kMessages * senders, (unsigned long long)outstanding, elapsed,
      hang.empty() ? "" : ", ", hang.c_str(), counts[0].retrains, counts[0].limit_hits, counts[0].timeouts,
      counts[0].naks_received, counts[0].replays, counts[1].retrains, counts[1].limit_hits, counts[1].naks_sent,
      counts[1].renaks, (unsigned long long)markers[0], (unsigned long long)markers[1],
      (unsigned long long)wire_trainings[0], (unsigned long long)wire_trainings[1],
      copies_after_loss, kFirstLost, resends_lost);
  std::printf("MEASURED %s x%d: %s\n", variant.name, width, seen.c_str());

  checks.check(lost_new[0] == kLostNew && (!variant.both || lost_new[1] == 1) &&
                   resends_lost == variant.resumes_lost && (variant.resumes_lost || nak_lost_at) &&
                   (!variant.partner_retrain || requested),
               "losses placed",
               text_of("A's new flits lost %d of %d, B's %d, resends after a resume lost %d of %d, a NAK %s%s",
                       lost_new[0], kLostNew, lost_new[1], resends_lost, variant.resumes_lost,
                       nak_lost_at ? "lost" : "never lost",
                       variant.partner_retrain ? (requested ? ", retrain_req written" : ", retrain_req not written")
                                               : ""));

  // Delivery, judged by the scoreboard of each channel, which reports a lost,
  // repeated or reordered message at the moment it happens
  checks.check(done && hang.empty() && outstanding == 0, "every message delivered within the progress bound",
               "stimulus: " + stimulus +
                   text_of("; expected: every message delivered exactly once and in order within %llu core cycles; "
                           "seen: ",
                           (unsigned long long)kProgressCycles) +
                   seen);

  // Link state at the end
  bool active = true;
  std::string states;
  for (int side = 0; side < kSides; side++) {
    active = active && status[side].valid && status[side].state == CLL_STATE_ACTIVE &&
             status[side].width == status_before[side].width && pair.monitor[side].width() == width;
    states += side_name(side) + " " + describe(status[side]) + (side ? "" : ", ");
  }
  checks.check(active && pair.link_up(), "link active at its width",
               text_of("expected active at x%d on both ends; seen ", width) + states);

  // A counted resend at count 0 starts a retrain, so the first loss must
  // retrain. A lost copy of 20 after a resume need not. No resend counts during
  // the go-back-N of the resume, so when B's NAK of that copy reaches A before
  // the pass ends, the resend for it recovers the loss without a retrain.
  const uint32_t least = 1;
  const uint32_t least_hits = variant.partner_retrain ? 0 : 1;
  checks.check(counts[0].valid && counts[0].retrains >= least && counts[0].limit_hits >= least_hits,
               "retrains for the losses",
               text_of("expected A LT_RETRAINS at least %u and TX_REPLAY_LIMIT at least %u; seen ", least,
                       least_hits) +
                   seen);

  // Upper bound from Re-NAK and replay timer. No resend counts while the
  // go-back-N of a resume is under way, so a loss costs at most one counted
  // retrain and the pass of its resume delivers the flit. A NAK that the
  // partner sent at its resume can still reach A just after a short pass has
  // ended and before that copy is acked, and its resend costs one more
  // retrain, so we allow two for each loss: the first one, each lost copy
  // after a resume, B's own lost flit, and the retrain_req at B.
  const uint32_t losses = uint32_t(1 + variant.resumes_lost + (variant.both ? 1 : 0) +
                                   (variant.partner_retrain ? 1 : 0));
  const uint32_t most = 2 * losses;
  checks.check(counts[0].valid && counts[0].retrains <= most, "at most two retrains per loss",
               text_of("expected A LT_RETRAINS at most %u for %u losses; seen ", most, losses) + seen);

  // Every retrain from active ends in one entry to active at each end, and
  // each entry writes one start marker
  checks.check(counts[1].valid && markers[0] == counts[0].retrains && markers[1] == counts[1].retrains &&
                   counts[0].retrains == counts[1].retrains,
               "one start marker per retrain",
               text_of("expected as many start markers on each direction's wire as LT_RETRAINS at each end, the same "
                       "at both ends; seen markers A->B %llu, B->A %llu, LT_RETRAINS A %u, B %u",
                       (unsigned long long)markers[0], (unsigned long long)markers[1], counts[0].retrains,
                       counts[1].retrains));

  // What the README's weakness is about: replay limit hits beyond one for each
  // lost copy of a flit, or any at all after a retrain_req
  const int lost_copies = variant.renak_a ? 0 : variant.resumes_lost;
  const int extra_a = int(counts[0].limit_hits) - (variant.partner_retrain ? 0 : 1 + lost_copies);
  const int extra_b = variant.both ? int(counts[1].limit_hits) - 1 : int(counts[1].limit_hits);
  std::printf("EXTRA %s x%d seed %llu: A replay limit hits beyond its losses %d, B %d; A retrained %d times before "
              "a copy of flit %u left\n",
              variant.name, width, (unsigned long long)seed, extra_a, extra_b, empty_periods, kFirstLost);

  write_reg(pair, 0, CLL_REG_REPLAY_LIMIT, CLL_REPLAY_LIMIT_RESET);
  write_reg(pair, 0, CLL_REG_RENAK_INTERVAL, CLL_RENAK_INTERVAL_RESET);
  write_reg(pair, 1, CLL_REG_REPLAY_LIMIT, CLL_REPLAY_LIMIT_RESET);
  write_reg(pair, 1, CLL_REG_RENAK_INTERVAL, CLL_RENAK_INTERVAL_RESET);
  if (done && hang.empty()) pair.drain(300000);
  pair.finish();
  return 0;
}

}  // namespace tb

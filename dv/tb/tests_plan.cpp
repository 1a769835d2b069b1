// Stored runs, start-up credit, empty TLAST words, lost NAKs, configure race and stale acks and replays

#include <algorithm>
#include <cstdarg>
#include <cstdio>
#include <map>
#include <set>
#include <vector>

#include "case_tests.h"
#include "cll_regs.h"
#include "nak_bound.h"
#include "register_map.h"

#ifndef TB_RX_VC_SLOTS
#define TB_RX_VC_SLOTS 512
#endif

namespace tb {

using namespace cases;

namespace {

constexpr int kRxVcSlots = TB_RX_VC_SLOTS;

bool ahead_of(uint16_t number, uint16_t base) {
  int diff = cll_ref::seq_diff(number, base);
  return diff > 0 && diff < cll_ref::kSeqHalf;
}

bool counts(LinkPair& pair, int side, const std::vector<unsigned>& indices, std::map<unsigned, uint32_t>* values) {
  bool ok = true;
  for (unsigned index : indices) ok = read_count(pair, side, index, &(*values)[index]) && ok;
  return ok;
}

std::string text_of(const char* format, ...) __attribute__((format(printf, 1, 2)));
std::string text_of(const char* format, ...) {
  char text[400];
  va_list args;
  va_start(args, format);
  std::vsnprintf(text, sizeof(text), format, args);
  va_end(args);
  return text;
}

void check_protocol_clean(LinkPair& pair, Checks& checks) {
  for (int side = 0; side < kSides; side++) {
    uint32_t tx = 0, rx = 0;
    bool readable = read_count(pair, side, CLL_CNT_TX_PROTOCOL_ERRORS, &tx) &&
                    read_count(pair, side, CLL_CNT_RX_PROTOCOL_ERRORS, &rx);
    checks.check(readable && tx == 0 && rx == 0, "protocol errors " + side_name(side),
                 "transmit " + std::to_string(tx) + ", receive " + std::to_string(rx));
  }
}

}  // namespace

// Flit 100 of A lost, the flits sent over the next round trip arrive good and wait
// at B, then the replay fills the gap
int test_lost_flit_run(Checks& checks, uint64_t seed, bool trace) {
  LinkPair pair(checks, options(seed, trace, "lost_flit_run"));
  if (!bring_up(pair, "training")) return 1;
  traffic(pair, 1.0, 1.0);

  constexpr uint16_t kLost = 100;
  uint32_t duplicates_before = 0;
  read_count(pair, 1, CLL_CNT_RX_DUPLICATES, &duplicates_before);

  int copies = 0, other_replays = 0, first_nak_gbn = -1;
  uint16_t newest = 0, newest_at_replay = 0;
  uint64_t replay_arrival = 0;
  uint64_t first_release = 0, run_released = 0;
  uint16_t early_ack = 0;
  bool early_ack_seen = false;
  pair.corrupt_hook = [&](const FlitInfo& info) {
    const cll_ref::Lcw& lcw = info.lcw;
    if (info.side == 0) {
      if (!lcw.is_data) return false;
      if (info.is_replay) {
        if (lcw.seq != kLost) {
          other_replays++;
          return false;
        }
        if (++copies == 2) {
          newest_at_replay = newest;
          replay_arrival = pair.receive_time(0, info);
        }
        return false;
      }
      newest = lcw.seq;
      if (lcw.seq != kLost) return false;
      copies++;
      return true;
    }

    // B's feedback: a NAK for 100, and acks that must not pass 99 before the replay arrives
    if (lcw.nak_seq != lcw.ack && lcw.nak_seq == kLost && first_nak_gbn < 0) first_nak_gbn = lcw.nak_gbn;
    bool covers = cll_ref::seq_diff(lcw.ack, kLost) < cll_ref::kSeqHalf;
    if (covers && (!replay_arrival || info.first_time < replay_arrival) && !early_ack_seen) {
      early_ack_seen = true;
      early_ack = lcw.ack;
    }
    if (replay_arrival && covers) {
      if (!first_release) first_release = info.time;
      if (!run_released && cll_ref::seq_diff(lcw.ack, kLost) >= cll_ref::seq_diff(newest_at_replay, kLost))
        run_released = info.time;
    }
    return false;
  };

  bool done = pair.run_until([&] { return run_released != 0; }, 60000);
  pair.corrupt_hook = nullptr;
  pair.run_cycles(2000);

  // A cannot resend 100 before B's NAK for it has come back, which takes at
  // least the least round trip, and under backlog a new flit leaves every flit
  // time meanwhile until the window is full. One flit is allowed for the flit
  // boundaries.
  const int depth = kReplayDepth[0];
  uint64_t flit = flit_time_ps(pair.monitor[0].width());
  int run = pair.rtt_samples ? std::min(int(pair.rtt_min / flit) - 1, depth - 1) : 0;
  uint16_t run_end = uint16_t(kLost + run);
  std::string expected =
      pair.rtt_samples
          ? text_of("expected at least N = min(floor(round trip %.1f ns / flit time %.0f ns) - 1, "
                    "REPLAY_DEPTH %d - 1) = %d",
                    double(pair.rtt_min) / 1000.0, double(flit) / 1000.0, depth, run)
          : "no round trip measured";

  int stored = cll_ref::seq_diff(newest_at_replay, kLost);
  checks.check(copies >= 2, "flit 100 lost and replayed",
               "flit 100 sent " + std::to_string(copies) + " times, the first copy lost");
  checks.check(replay_arrival && run > 0 && ahead_of(newest_at_replay, uint16_t(run_end - 1)),
               "flits over a round trip before the replay",
               text_of("A's newest flit was %u when the replay of 100 left, against 101 to %u, ", newest_at_replay,
                       run_end) +
                   expected);
  checks.check(first_nak_gbn == 0, "selective NAK for 100",
               first_nak_gbn < 0 ? "no NAK for 100 from B"
                                 : text_of("first NAK for 100 has nak_gbn %d", first_nak_gbn));
  checks.check(!early_ack_seen, "ack held below the gap",
               early_ack_seen ? text_of("B sent ack %u before the replay of 100 reached it", early_ack)
                              : "B's acks stayed at or below 99 until the replay arrived");

  uint64_t drain = run_released - first_release;
  std::string detail = text_of("%d flits stored behind 100, ack from 100 to %u in %.1f ns (%.2f flit times)", stored,
                               newest_at_replay, double(drain) / 1000.0, double(drain) / double(flit));
  checks.check(done && run > 0 && stored >= run, "stored run released", detail + ", " + expected);
  checks.check(done && drain <= uint64_t(stored + 2) * flit, "stored run release rate", detail);

  uint32_t duplicates = 0;
  bool readable = read_count(pair, 1, CLL_CNT_RX_DUPLICATES, &duplicates);
  checks.check(copies == 2 && other_replays == 0 && readable && duplicates == duplicates_before,
               "one resend",
               text_of("flit 100 sent %d times, %d other replays from A, B duplicates +%u", copies, other_replays,
                       duplicates - duplicates_before));
  check_protocol_clean(pair, checks);
  pair.drain(300000);
  pair.finish();
  return 0;
}

// Credit from start-up at RX_VC_SLOTS, after a full drain and across the 1024-slot wrap
int test_credit_start(Checks& checks, uint64_t seed, bool trace) {
  LinkPair pair(checks, options(seed, trace, "credit_start"));
  checks.note("RX_VC_SLOTS " + std::to_string(kRxVcSlots));

  // A offers whole words from reset on, while B's master ports take nothing. B sends
  // light traffic until the first drain.
  for (int vc = 0; vc < kChannels; vc++) {
    pair.source[1][vc].config.enabled = true;
    pair.source[1][vc].config.valid_prob = 0.2;
    SourceConfig& config = pair.source[0][vc].config;
    config = SourceConfig();
    config.enabled = true;
    config.slot_choices = {4, 8, 12, 16};
    pair.sink[1][vc].ready_prob = 0.0;
  }

  // Credit fields on the wire, by sender and channel
  bool field_seen[kSides][kChannels] = {};
  int first_field[kSides][kChannels] = {};
  uint64_t first_arrival[kSides][kChannels] = {};
  uint8_t last_field[kSides][kChannels] = {};
  uint64_t delay[kSides];
  for (int side = 0; side < kSides; side++)
    delay[side] = *std::min_element(pair.channel[side].delay, pair.channel[side].delay + kLanes);
  pair.corrupt_hook = [&](const FlitInfo& info) {
    int vc = info.lcw.credit_vc;
    if (vc >= kChannels) return false;
    if (!field_seen[info.side][vc]) {
      field_seen[info.side][vc] = true;
      first_field[info.side][vc] = info.lcw.credit;
      first_arrival[info.side][vc] = info.time + delay[info.side];
    }
    last_field[info.side][vc] = info.lcw.credit;
    return false;
  };

  if (!bring_up(pair, "training")) return 1;

  // First field of every channel in both directions
  int start_field = (kRxVcSlots / 4) & 255;
  for (int side = 0; side < kSides; side++) {
    std::string text;
    bool ok = true;
    for (int vc = 0; vc < kChannels; vc++) {
      ok = ok && field_seen[side][vc] && first_field[side][vc] == start_field;
      text += " ch" + std::to_string(vc) + " " +
              (field_seen[side][vc] ? std::to_string(first_field[side][vc]) : "none");
    }
    checks.check(ok, "first credit field from " + side_name(side),
                 "expected " + std::to_string(start_field) + " on every channel, seen" + text);
  }

  // Fills every channel of B and checks that A took exactly the credit it was given
  auto fill = [&](const std::string& label, const uint64_t before[kChannels]) {
    for (int vc = 0; vc < kChannels; vc++) {
      pair.sink[1][vc].ready_prob = 0.0;
      pair.source[0][vc].config.enabled = true;
    }
    uint64_t last_total = 0, quiet = 0;
    while (quiet < 6000) {
      pair.run_cycles(500);
      uint64_t total = 0;
      for (int vc = 0; vc < kChannels; vc++) total += pair.source[0][vc].accepted_slots;
      quiet = total == last_total ? quiet + 500 : 0;
      last_total = total;
    }
    std::string text;
    bool ok = true;
    for (int vc = 0; vc < kChannels; vc++) {
      uint64_t taken = pair.source[0][vc].accepted_slots - before[vc];
      ok = ok && taken == uint64_t(kRxVcSlots);
      text += " ch" + std::to_string(vc) + " " + std::to_string(taken);
    }
    checks.check(ok, "credit " + label,
                 "slots taken with B's ports stalled, expected " + std::to_string(kRxVcSlots) + ":" + text);
  };

  // Every slot delivered, then the last field of each channel must name all of them as freed
  auto drain_all = [&](const std::string& label) {
    pair.set_ready_prob(1.0);
    bool done = pair.drain(400000);
    pair.run_cycles(2000);
    std::string text;
    bool ok = done;
    for (int vc = 0; vc < kChannels; vc++) {
      int expected = int(((uint64_t(kRxVcSlots) + pair.source[0][vc].accepted_slots) / 4) & 255);
      ok = ok && last_field[1][vc] == expected;
      text += text_of(" ch%d %u (expected %d)", vc, last_field[1][vc], expected);
    }
    checks.check(ok, "credit fields after " + label, "B's last fields:" + text);
  };

  uint64_t start[kChannels] = {};
  fill("at start-up", start);
  for (int vc = 0; vc < kChannels; vc++) {
    uint64_t first_taken = pair.board[0][vc].sent.empty() ? UINT64_MAX : pair.board[0][vc].sent.front().first_time;
    checks.check(first_taken != UINT64_MAX && first_taken >= first_arrival[1][vc],
                 "nothing taken before the first field ch" + std::to_string(vc),
                 first_taken == UINT64_MAX
                     ? "no word taken"
                     : text_of("first word at %.3f us, first field could arrive at %.3f us", double(first_taken) * 1e-6,
                               double(first_arrival[1][vc]) * 1e-6));
  }
  drain_all("the first drain");

  // Full credit again after the drain
  uint64_t after_drain[kChannels];
  for (int vc = 0; vc < kChannels; vc++) after_drain[vc] = pair.source[0][vc].accepted_slots;
  fill("after a full drain", after_drain);
  drain_all("the second drain");

  // Channel 0 alone past the 1024-slot wrap of its sent count
  uint64_t wrap_start = pair.source[0][0].accepted_slots;
  pair.source[0][0].config.enabled = true;
  pair.set_ready_prob(1.0);
  bool wrapped = pair.run_until([&] { return pair.source[0][0].accepted_slots >= wrap_start + 1100; }, 200000);
  checks.check(wrapped, "channel 0 past the wrap",
               std::to_string(pair.source[0][0].accepted_slots - wrap_start) + " slots, " +
                   std::to_string(pair.source[0][0].accepted_slots) + " since reset");
  drain_all("the wrap");
  uint64_t after_wrap[kChannels];
  for (int vc = 0; vc < kChannels; vc++) after_wrap[vc] = pair.source[0][vc].accepted_slots;
  fill("after the wrap", after_wrap);
  drain_all("the last fill");
  pair.corrupt_hook = nullptr;

  uint32_t overflows = 0;
  bool readable = read_count(pair, 1, CLL_CNT_RX_BUFFER_OVERFLOWS, &overflows);
  checks.check(readable && overflows == 0, "no channel buffer overflow", "B " + std::to_string(overflows));
  checks.note(text_of("cover credit_512 %u, sent_wrap %u", pair.wire_cover.credit_512, pair.wire_cover.sent_wrap));
  check_protocol_clean(pair, checks);
  pair.finish();
  return 0;
}

// Messages closed by an empty TLAST word after a pause, and empty messages between them
int test_empty_tlast(Checks& checks, uint64_t seed, bool trace) {
  LinkPair pair(checks, options(seed, trace, "empty_tlast"));
  if (!bring_up(pair, "training")) return 1;
  for (int side = 0; side < kSides; side++)
    for (int vc = 0; vc < kChannels; vc++) {
      SourceConfig& config = pair.source[side][vc].config;
      config = SourceConfig();
      config.enabled = true;
      config.valid_prob = 0.7;
      config.empty_last_prob = 0.5;
      config.message_gap_max = 8;
    }
  pair.set_ready_prob(0.9);

  // Last slot of each message, to find it in A's flits
  std::map<std::string, std::pair<int, uint32_t>> last_slot;  // slot bytes to channel and index
  std::map<std::pair<int, uint32_t>, uint64_t> closes;       // ps, empty closing word taken
  std::map<std::pair<int, uint32_t>, uint64_t> on_wire;  // ps, first flit carrying the last slot
  pair.flit_observer = [&](const FlitInfo& info, bool, uint64_t) {
    if (info.side != 0 || !info.is_new || !info.lcw.is_data) return;
    for (int slot = 0; slot < info.lcw.slot_count; slot++) {
      if (!((info.lcw.slot_last >> slot) & 1)) continue;
      std::string bytes(reinterpret_cast<const char*>(info.flit + slot * kSlotBytes), kSlotBytes);
      auto found = last_slot.find(bytes);
      if (found != last_slot.end()) on_wire.emplace(found->second, info.first_time);
    }
  };

  // Watch A's sources every cycle for the words that close messages
  uint64_t closes_seen[kChannels] = {};
  size_t known[kChannels] = {};
  auto watch = [&](int cycles) {
    for (int cycle = 0; cycle < cycles; cycle++) {
      pair.run_cycles(1);
      for (int vc = 0; vc < kChannels; vc++) {
        Source& source = pair.source[0][vc];
        ChannelScoreboard& board = pair.board[0][vc];
        for (; known[vc] < board.sent.size(); known[vc]++) {
          const SentMessage& message = board.sent[known[vc]];
          last_slot[std::string(reinterpret_cast<const char*>(message.bytes.data() + message.bytes.size() - kSlotBytes),
                                kSlotBytes)] = {vc, message.index};
        }
        if (source.empty_closes > closes_seen[vc] && !board.sent.empty()) {
          closes_seen[vc] = source.empty_closes;
          closes[{vc, board.sent.back().index}] = pair.now();
        }
      }
    }
  };
  uint64_t empty_planned[kSides] = {};
  for (int round = 0; round < 12; round++) {
    for (int side = 0; side < kSides; side++)
      for (int vc = 0; vc < kChannels; vc++) {
        pair.source[side][vc].config.empty_messages += 2;
        empty_planned[side] += 2;
      }
    watch(2000);
  }

  // Open messages finish, with their pauses, before the drain
  pair.enable_sources(false);
  watch(4000);
  pair.drain(300000);
  pair.flit_observer = nullptr;

  uint64_t early = 0, checked = 0;
  std::string early_text;
  for (const auto& close : closes) {
    auto wire = on_wire.find(close.first);
    if (wire == on_wire.end()) continue;
    checked++;
    if (wire->second <= close.second && early++ == 0)
      early_text = text_of(", first: ch%d message %u on the wire at %.3f us, closed at %.3f us", close.first.first,
                           close.first.second, double(wire->second) * 1e-6, double(close.second) * 1e-6);
  }

  uint64_t empty_closes = 0;
  for (int vc = 0; vc < kChannels; vc++) empty_closes += pair.source[0][vc].empty_closes;
  checks.check(checked > 20 && checked == empty_closes && early == 0, "held-back slot waits for the empty word",
               text_of("%llu messages of A closed by an empty word, %llu last slots found on the wire, %llu sent "
                       "before their closing word%s",
                       (unsigned long long)empty_closes, (unsigned long long)checked, (unsigned long long)early,
                       early_text.c_str()));

  // Empty messages are counted once per cycle, so simultaneous ones on two channels count once
  for (int side = 0; side < kSides; side++) {
    std::set<uint64_t> cycles;
    uint64_t offered = 0;
    for (int vc = 0; vc < kChannels; vc++) {
      for (uint64_t time : pair.source[side][vc].empty_times) cycles.insert(time);
      offered += pair.source[side][vc].empty_times.size();
    }
    uint32_t counted = 0, irq = 0, entry = 0, messages = 0;
    bool readable = read_count(pair, side, CLL_CNT_TX_EMPTY_MESSAGES, &counted) &&
                    read_reg(pair, side, CLL_REG_IRQ_STATUS, &irq) && read_reg(pair, side, CLL_REG_LOG_DATA, &entry) &&
                    read_count(pair, 1 - side, CLL_CNT_RX_MESSAGES, &messages);
    checks.check(readable && offered == empty_planned[side] && counted == cycles.size(),
                 "empty messages counted at " + side_name(side),
                 text_of("%llu offered and taken in %zu cycles, TX_EMPTY_MESSAGES %u", (unsigned long long)offered,
                         cycles.size(), counted));
    unsigned code = (entry & CLL_LOG_CODE_MASK) >> CLL_LOG_CODE_SHIFT;
    checks.check(readable && (irq & CLL_IRQ_ERROR) && code == CLL_LOG_EMPTY_MESSAGE,
                 "empty message logged at " + side_name(side),
                 "IRQ_STATUS " + hex(irq) + ", oldest log entry " + hex(entry));
    uint64_t delivered = 0;
    for (int vc = 0; vc < kChannels; vc++) delivered += pair.board[side][vc].delivered;
    checks.check(readable && messages == delivered, "message ends at " + side_name(1 - side),
                 text_of("RX_MESSAGES %u, messages delivered %llu", messages, (unsigned long long)delivered));
  }
  checks.note("cover empty_word_close " + std::to_string(pair.wire_cover.empty_word_close));
  check_protocol_clean(pair, checks);
  pair.finish();
  return 0;
}

// Flits 200 to 203 of A lost, and the first NAK of each lost on the way back.
// With lose_copies the copy of each first NAK is lost too, so only the re-NAK
// can bring the flits back.
int test_nak_train_lost(Checks& checks, uint64_t seed, bool trace, bool lose_copies) {
  const std::string name = lose_copies ? "nak_train_copies_lost" : "nak_train_lost";
  LinkPair pair(checks, options(seed, trace, name));
  if (!bring_up(pair, "training")) return 1;

  // Replay timer off at A
  bool written = write_reg(pair, 0, CLL_REG_REPLAY_TIMEOUT, 0);
  uint32_t interval = 0;
  read_reg(pair, 1, CLL_REG_RENAK_INTERVAL, &interval);
  checks.check(written && interval > 0, "setup",
               "REPLAY_TIMEOUT 0 at A, RENAK_INTERVAL " + std::to_string(interval) + " at B");
  std::map<unsigned, uint32_t> before[kSides];
  counts(pair, 0, {CLL_CNT_TX_REPLAY_TIMEOUTS}, &before[0]);
  counts(pair, 1, {CLL_CNT_RX_RENAKS, CLL_CNT_RX_DUPLICATES}, &before[1]);

  // Copy spacing in B's outgoing flits, and the re-NAK interval I and its
  // quarter Q in core cycles, at the trained width
  const int width = pair.monitor[1].width();
  const uint64_t copy_latest = width >= 8 ? 11 : 10;
  const uint64_t three_flits = width >= 8 ? 5 : width == 4 ? 9 : width == 2 ? 18 : 35;
  const uint64_t full_interval = uint64_t(interval) + three_flits;
  const uint64_t quarter = (full_interval + 3) / 4;
  const uint64_t flit_cycles = (flit_time_ps(width) + kCorePeriod - 1) / kCorePeriod;

  constexpr uint16_t kFirstLost = 200;
  constexpr size_t kLostFlits = 4;
  struct Lost {
    int copies = 0;
    bool acked = false;
    std::vector<uint64_t> flits, cycles;  // B's outgoing flit count and core cycle of each NAK
  };
  std::map<uint16_t, Lost> lost;
  for (uint16_t seq = kFirstLost; seq < kFirstLost + kLostFlits; seq++) lost[seq] = Lost();
  int other_replays = 0;
  uint64_t b_flits = 0;
  pair.corrupt_hook = [&](const FlitInfo& info) {
    const cll_ref::Lcw& lcw = info.lcw;
    if (info.side == 0) {
      if (!lcw.is_data) return false;
      auto entry = lost.find(lcw.seq);
      if (entry == lost.end() || entry->second.acked) {
        other_replays += info.is_replay;
        return false;
      }
      return ++entry->second.copies == 1;
    }

    // B's flits, counted whether or not they carry a NAK
    uint64_t flit = b_flits++;
    for (auto& entry : lost)
      if (entry.second.copies && !ahead_of(entry.first, lcw.ack)) entry.second.acked = true;
    if (lcw.nak_seq == lcw.ack || lcw.nak_gbn) return false;
    auto entry = lost.find(lcw.nak_seq);
    if (entry == lost.end() || entry->second.acked) return false;
    Lost& item = entry->second;
    item.flits.push_back(flit);
    item.cycles.push_back(info.first_time / kCorePeriod);
    return item.flits.size() == 1 || (lose_copies && item.flits.size() == 2);
  };
  traffic(pair, 1.0, 1.0);
  auto recovered = [&] {
    for (const auto& entry : lost)
      if (!entry.second.acked) return false;
    return true;
  };
  bool done = pair.run_until(recovered, 40000);
  pair.run_cycles(3000);
  pair.corrupt_hook = nullptr;

  // The copy leaves 9 or 10 outgoing flits after the first NAK (9 to 11 at x8).
  // A re-NAK is due 4Q + 1 to 5Q cycles after the copy and reaches the NAK
  // output 2 cycles later. It then waits for an outgoing flit behind the
  // re-NAKs of the lower numbers, each of which can cost two flits at x8
  // because of the hold after every NAK.
  std::string detail;
  bool copy_timing = true, renak_timing = true, once = true;
  uint64_t earliest = UINT64_MAX, latest = 0;
  size_t ahead = 0;
  const size_t expected_naks = lose_copies ? 3 : 2;
  for (const auto& entry : lost) {
    const Lost& item = entry.second;
    uint64_t spacing = item.flits.size() >= 2 ? item.flits[1] - item.flits[0] : 0;
    detail += text_of(" %u: sent %d times, %zu NAKs, copy %llu flits after the first", entry.first, item.copies,
                      item.flits.size(), (unsigned long long)spacing);
    copy_timing = copy_timing && spacing >= 9 && spacing <= copy_latest;
    once = once && item.copies == 2 && item.flits.size() == expected_naks;
    if (lose_copies) {
      uint64_t after = item.cycles.size() >= 3 ? item.cycles[2] - item.cycles[1] : 0;
      uint64_t low = 4 * quarter + 3 - NakBound::kSlackCycles;
      uint64_t high = 5 * quarter + 3 + NakBound::kSlackCycles + (width >= 8 ? 2 : 1) * (ahead + 1) * flit_cycles;
      detail += text_of(", re-NAK %llu cycles after the copy (%llu to %llu)", (unsigned long long)after,
                        (unsigned long long)low, (unsigned long long)high);
      renak_timing = renak_timing && item.cycles.size() >= 3 && after >= low && after <= high;
      if (item.cycles.size() >= 3) {
        earliest = std::min(earliest, item.cycles[2]);
        latest = std::max(latest, item.cycles[2]);
      }
    }
    detail += ";";
    ahead++;
  }
  checks.check(done, "four flits lost and recovered", detail);
  checks.check(done && copy_timing, "copy of each first NAK", detail);
  if (lose_copies) {
    checks.check(done && renak_timing, "re-NAK 4Q + 3 to 5Q + 3 cycles after the lost copy",
                 text_of("x%d, I %llu, Q %llu;", width, (unsigned long long)full_interval,
                         (unsigned long long)quarter) +
                     detail);
    bool together = done && latest >= earliest && latest - earliest < full_interval;
    checks.check(together, "re-NAKs in one interval",
                 text_of("re-NAKs of the four numbers within %llu cycles",
                         (unsigned long long)(latest >= earliest ? latest - earliest : 0)));
    if (together) pair.wire_cover.renak_several++;
  }

  std::map<unsigned, uint32_t> after[kSides];
  bool readable = counts(pair, 0, {CLL_CNT_TX_REPLAY_TIMEOUTS}, &after[0]) &&
                  counts(pair, 1, {CLL_CNT_RX_RENAKS, CLL_CNT_RX_DUPLICATES}, &after[1]);
  uint32_t renaks = after[1][CLL_CNT_RX_RENAKS] - before[1][CLL_CNT_RX_RENAKS];
  uint32_t duplicates = after[1][CLL_CNT_RX_DUPLICATES] - before[1][CLL_CNT_RX_DUPLICATES];
  uint32_t timeouts = after[0][CLL_CNT_TX_REPLAY_TIMEOUTS] - before[0][CLL_CNT_TX_REPLAY_TIMEOUTS];
  const uint32_t expected_renaks = lose_copies ? kLostFlits : 0;
  checks.check(readable && renaks == expected_renaks, "re-NAKs counted",
               text_of("RX_RENAKS +%u, expected %u", renaks, expected_renaks));
  checks.check(readable && once && duplicates == 0 && other_replays == 0 && timeouts == 0, "one resend each",
               text_of("B duplicates +%u, %d other replays from A, A replay timeouts +%u;", duplicates,
                       other_replays, timeouts) +
                   detail);
  write_reg(pair, 0, CLL_REG_REPLAY_TIMEOUT, CLL_REPLAY_TIMEOUT_RESET);
  check_protocol_clean(pair, checks);
  pair.drain(300000);
  pair.finish();
  return 0;
}

// A's configure step times out alone while B stays in configure with the width it
// chose, and A comes back with a lower cap. B must follow, and the link must come
// up at that width without a second failure.
int test_configure_race(Checks& checks, uint64_t seed, bool trace) {
  LinkPair pair(checks, options(seed, trace, "configure_race"));
  if (!bring_up(pair, "training")) return 1;
  traffic(pair, 0.8, 0.8);
  pair.run_cycles(3000);

  constexpr uint32_t kStepTimeout = 20000;
  bool written = write_reg(pair, 0, CLL_REG_TRAIN_TIMEOUT, kStepTimeout) &&
                 write_reg(pair, 1, CLL_REG_TRAIN_TIMEOUT, kStepTimeout);
  checks.check(written, "train timeout", "TRAIN_TIMEOUT " + std::to_string(kStepTimeout) + " at both ends");
  std::map<unsigned, uint32_t> before[kSides];
  std::vector<unsigned> watched = {CLL_CNT_LT_TRAIN_FAILURES, CLL_CNT_LT_LINK_DOWN, CLL_CNT_LT_DEGRADES};
  for (int side = 0; side < kSides; side++) counts(pair, side, watched, &before[side]);
  uint64_t trainings[kSides] = {pair.monitor[0].trainings, pair.monitor[1].trainings};

  // A's words are lost until A has sent TS_CONFIG for 3,000 cycles, so B stays in
  // lock and reaches configure that much later. B's words are lost from A's first
  // TS_CONFIG until A's training fails, so A never chooses and times out alone.
  TrainingTrace history(checks);
  uint64_t a_config_at = 0, a_failed_at = 0;
  uint64_t hold = 3000 * kCorePeriod;
  int lowest_cap = kLanes;
  pair.channel[0].word_hook = [&](int, const LaneWord& word, uint64_t now) {
    history.word(0, word, now);
    cll_ref::TsWord ts;
    if (!cll_ref::ts_parse(word.data(), &ts)) return false;
    if (ts.type == cll_ref::kTsConfig && !a_config_at) a_config_at = now;
    if (a_config_at && ts.type == cll_ref::kTsLock && !a_failed_at && ts.width < kLanes) a_failed_at = now;
    if (ts.type == cll_ref::kTsLock) lowest_cap = std::min(lowest_cap, int(ts.width));
    return !a_config_at || now < a_config_at + hold;
  };
  pair.channel[1].word_hook = [&](int, const LaneWord& word, uint64_t now) {
    history.word(1, word, now);
    cll_ref::TsWord ts;
    if (!cll_ref::ts_parse(word.data(), &ts)) return false;
    if (ts.type == cll_ref::kTsLock) lowest_cap = std::min(lowest_cap, int(ts.width));
    return a_config_at && !a_failed_at;
  };

  bool requested = write_reg(pair, 1, CLL_REG_CONTROL, CLL_CONTROL_LINK_ENABLE_MASK | CLL_CONTROL_RETRAIN_MASK, 0x1);
  checks.check(requested, "retrain request", "CONTROL.RETRAIN written at B");
  bool failed = pair.run_until([&] { return a_failed_at != 0; }, 4 * kStepTimeout);
  checks.check(failed, "A's configure step fails alone",
               failed ? text_of("A entered configure at %.3f us and came back with a lower cap at %.3f us",
                                double(a_config_at) * 1e-6, double(a_failed_at) * 1e-6)
                      : "A's training did not fail");
  if (!failed) return 0;

  // Up again within one step timeout of A's return, at the width of A's new cap
  auto trained = [&] {
    return pair.monitor[0].trainings > trainings[0] && pair.monitor[1].trainings > trainings[1] && pair.link_up();
  };
  bool prompt = pair.run_until(trained, kStepTimeout);
  bool up = prompt || pair.run_until(trained, kTrainCycles);
  checks.check(prompt, "trained promptly after A's return",
               text_of("%s %llu core cycles after A's lower cap first showed", up ? "link up" : "link not up",
                       (unsigned long long)((pair.now() - a_failed_at) / kCorePeriod)));
  int expected = kLanes / 2;
  checks.check(up && pair.monitor[0].width() == expected && pair.monitor[1].width() == expected &&
                   lowest_cap >= expected,
               "width one step down",
               text_of("A->B x%d, B->A x%d, lowest cap in TS_LOCK x%d, expected x%d", pair.monitor[0].width(),
                       pair.monitor[1].width(), lowest_cap, expected));
  pair.channel[0].word_hook = nullptr;
  pair.channel[1].word_hook = nullptr;

  std::map<unsigned, uint32_t> after[kSides];
  for (int side = 0; side < kSides; side++) {
    bool readable = counts(pair, side, watched, &after[side]);
    uint32_t failures = after[side][CLL_CNT_LT_TRAIN_FAILURES] - before[side][CLL_CNT_LT_TRAIN_FAILURES];
    uint32_t down = after[side][CLL_CNT_LT_LINK_DOWN] - before[side][CLL_CNT_LT_LINK_DOWN];
    uint32_t want = side == 0 ? 1 : 0;
    checks.check(readable && failures == want && down == 0, "training failures " + side_name(side),
                 text_of("+%u, expected %u; link down +%u; STATUS %s", failures, want, down,
                         describe(read_status(pair, side)).c_str()));
  }
  if (!up) return 0;
  pair.run_cycles(5000);
  check_protocol_clean(pair, checks);
  pair.drain(400000);
  pair.finish();
  return 0;
}

// A replay that B must take as old: its number is behind B's E across 1023 to 0.
// A stops just below the wrap and sends idle flits carrying its next number X.
// Eight of them fail, so B NAKs X from its NAK front, and A starts sending again
// at once. The NAK reaches A after A has sent X, so A resends X, which B already
// holds, while B's E has passed 0.
int test_stale_replay_wrap(Checks& checks, uint64_t seed, bool trace) {
  LinkPair pair(checks, options(seed, trace, "stale_replay_wrap"));
  if (!bring_up(pair, "training")) return 1;
  traffic(pair, 1.0, 1.0);

  std::map<unsigned, uint32_t> before;
  counts(pair, 1, {CLL_CNT_RX_DUPLICATES}, &before);

  // A's flits all arrive good and in order, so B's E is one past A's newest new flit ahead of a replay
  constexpr uint16_t kStop = 990;
  constexpr int kFailedIdles = 8;
  uint16_t next_new = 0, idle_seq = 0;
  bool stopped = false;
  int failed_idles = 0, naks_for_idle = 0;
  struct Replay {
    uint16_t seq, expected;
  };
  std::vector<Replay> replays;
  pair.corrupt_hook = [&](const FlitInfo& info) {
    const cll_ref::Lcw& lcw = info.lcw;
    if (info.side == 1) {
      if (failed_idles && lcw.nak_seq != lcw.ack && lcw.nak_seq == idle_seq) naks_for_idle++;
      return false;
    }
    if (lcw.is_data) {
      if (info.is_new) {
        next_new = cll_ref::seq_add(lcw.seq, 1);
        if (!stopped && lcw.seq >= kStop) {
          stopped = true;
          for (int vc = 0; vc < kChannels; vc++) pair.source[0][vc].config.enabled = false;
        }
      } else {
        replays.push_back({lcw.seq, next_new});
      }
      return false;
    }
    if (!stopped || failed_idles >= kFailedIdles) return false;
    if (!failed_idles) idle_seq = lcw.seq;
    if (++failed_idles == kFailedIdles)
      for (int vc = 0; vc < kChannels; vc++) pair.source[0][vc].config.enabled = true;
    return true;
  };
  bool replayed = pair.run_until([&] { return !replays.empty(); }, 60000);
  pair.run_cycles(3000);
  pair.corrupt_hook = nullptr;

  checks.check(failed_idles == kFailedIdles && naks_for_idle >= 1, "failed idles NAKed",
               text_of("%d idle flits with seq %u failed, %d NAKs for %u from B", failed_idles, idle_seq, naks_for_idle,
                       idle_seq));
  std::string detail;
  bool stale = false;
  for (const Replay& replay : replays) {
    int behind = cll_ref::seq_diff(replay.expected, replay.seq);
    bool across = replay.seq > replay.expected;
    if (detail.size() < 200)
      detail += text_of("replay of %u with B's E at %u (%d behind); ", replay.seq, replay.expected, behind);
    stale = stale || (replay.seq == idle_seq && behind >= 1 && behind <= cll_ref::kSeqHalf && across);
  }
  checks.check(replayed && stale, "replay behind E across the wrap", detail);

  std::map<unsigned, uint32_t> after;
  bool readable = counts(pair, 1, {CLL_CNT_RX_DUPLICATES}, &after);
  uint32_t duplicates = after[CLL_CNT_RX_DUPLICATES] - before[CLL_CNT_RX_DUPLICATES];
  checks.check(readable && duplicates == replays.size() && pair.monitor[0].trainings == 1,
               "stale replays discarded as old",
               text_of("%zu replays from A, B duplicates +%u, %llu trainings", replays.size(), duplicates,
                       (unsigned long long)pair.monitor[0].trainings));
  if (replayed && stale && duplicates == replays.size()) pair.wire_cover.stale_replay_old++;
  check_protocol_clean(pair, checks);
  pair.drain(300000);
  pair.finish();
  return 0;
}

// B holds a full reorder buffer behind a missing flit, the flit arrives, and B's
// lane lock drops just after it, so B retrains while it releases the stored run.
// B's first ack after resume is then behind the E it advertised in configure.
int test_ack_behind_resume(Checks& checks, uint64_t seed, bool trace) {
  LinkPair pair(checks, options(seed, trace, "ack_behind_resume"));
  if (!bring_up(pair, "training")) return 1;

  // Light traffic fills the window with part-full flits before the channel buffers fill
  traffic(pair, 0.05, 1.0);
  pair.run_cycles(3000);
  uint64_t trainings[kSides] = {pair.monitor[0].trainings, pair.monitor[1].trainings};

  const int room = std::min(kReorderDepth[1], kReplayDepth[0]) - 1;
  int target = -1, stored = 0;
  bool let_through = false;
  uint64_t target_arrival = 0;
  int resume_ack = -1;
  pair.corrupt_hook = [&](const FlitInfo& info) {
    const cll_ref::Lcw& lcw = info.lcw;
    if (info.side == 1) {
      if (pair.monitor[1].trainings > trainings[1] && resume_ack < 0) resume_ack = lcw.ack;
      return false;
    }
    if (!lcw.is_data || pair.monitor[0].trainings > trainings[0]) return false;
    if (target < 0 && info.is_new) target = lcw.seq;
    if (lcw.seq != target) {
      if (info.is_new && !let_through) stored++;
      return false;
    }
    if (let_through) {
      if (!target_arrival) target_arrival = pair.receive_time(0, info);
      return false;
    }
    let_through = stored >= room;
    if (let_through) target_arrival = pair.receive_time(0, info);
    return !let_through;
  };

  // E that B advertises in its configure words
  int advertised = -1;
  pair.channel[1].word_hook = [&](int, const LaneWord& word, uint64_t) {
    cll_ref::TsWord ts;
    if (cll_ref::ts_parse(word.data(), &ts) && ts.type == cll_ref::kTsConfig) advertised = ts.expected_seq;
    return false;
  };

  bool arrived = pair.run_until([&] { return target_arrival && pair.now() >= target_arrival; }, 60000);
  checks.check(arrived, "stored run at B",
               text_of("flit %d lost until %d later flits were sent, then let through", target, stored));
  if (!arrived) return 0;

  // Lock loss on one of B's receive lanes a few core cycles after the flit is taken
  pair.run_cycles(6);
  uint64_t lock_lost = pair.now();
  int lane = kLanes - 1;
  pair.channel[0].lost[lane] = true;
  for (int i = 0; i < 40; i++) pair.step_to_lane_edge(1);
  pair.channel[0].lost[lane] = false;
  bool up = wait_retrained(pair, trainings, kTrainCycles);
  uint64_t training_ns = (pair.now() - lock_lost) / 1000;
  pair.run_cycles(3000);
  pair.corrupt_hook = nullptr;
  pair.channel[1].word_hook = nullptr;

  checks.check(up, "retrain", text_of("both directions trained again %llu ns after the lock loss",
                                      (unsigned long long)training_ns));
  bool behind = advertised >= 0 && resume_ack >= 0 &&
                ahead_of(cll_ref::seq_add(uint16_t(advertised), 1023), uint16_t(resume_ack));
  checks.check(up && advertised == cll_ref::seq_add(uint16_t(target), uint16_t(stored + 1)),
               "E advertised past the run",
               text_of("B advertised E %d, missing flit %d with %d stored after it", advertised, target, stored));
  checks.check(up && behind, "first ack after resume behind the advertised E",
               text_of("B's first ack after resume %d, advertised E %d", resume_ack, advertised));
  if (up && behind) pair.wire_cover.ack_behind_resume++;
  check_protocol_clean(pair, checks);
  pair.drain(300000);
  pair.finish();
  return 0;
}

}  // namespace tb

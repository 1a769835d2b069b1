// Message path across a partner restart and a retrain: dropped rest, rebase, truncation, held slot

#include <algorithm>
#include <cstdio>

#include "case_tests.h"
#include "cll_regs.h"
#include "register_map.h"

#ifndef TB_RX_VC_SLOTS
#define TB_RX_VC_SLOTS 512
#endif

namespace tb {

using namespace cases;

namespace {

constexpr int kRxVcSlots = TB_RX_VC_SLOTS;
constexpr int kLongPause = 10000000;  // core cycles, longer than any test

std::string text_of(const char* format, long long a, long long b = 0, long long c = 0, long long d = 0) {
  char text[300];
  std::snprintf(text, sizeof(text), format, a, b, c, d);
  return text;
}

// A source that sends exactly one message of the given slots and then pauses with it
// open, so only an empty TLAST word can close it
void open_message(Source& source, int slots) {
  SourceConfig& config = source.config;
  config = SourceConfig();
  config.enabled = true;
  config.slot_choices = {slots};
  config.empty_last_prob = 1.0;
  config.empty_last_pause_min = kLongPause;
  config.empty_last_pause_max = kLongPause;
  config.max_messages = source.accepted_messages + 1;
}

// Light traffic on one channel, so each direction carries some messages
void light(Source& source, double valid_prob) {
  source.config = SourceConfig();
  source.config.enabled = true;
  source.config.valid_prob = valid_prob;
}

void core_reset(LinkPair& pair, int side) {
  pair.set_core_reset(side, true);
  pair.run_cycles(40);
  pair.step_to_core_edge(side);
  pair.set_core_reset(side, false);
}

bool relink(LinkPair& pair, Checks& checks) {
  uint64_t trainings[kSides] = {pair.monitor[0].trainings, pair.monitor[1].trainings};
  bool done = wait_retrained(pair, trainings, kTrainCycles);
  checks.check(done, "retrain", done ? "both directions trained again" : "no new training");
  return done;
}

// The credit field of consecutive flits on the wire steps through the channels. Flits
// written before a flush never reach the wire, so each training starts the check again.
struct CreditRotation {
  uint64_t flits = 0, breaks = 0;
  int last[kSides] = {-1, -1};
  uint64_t session[kSides] = {};
  std::string first_break;

  void flit(const LinkPair& pair, const FlitInfo& info) {
    int side = info.side;
    int vc = info.lcw.credit_vc;
    if (pair.monitor[side].trainings != session[side]) {
      session[side] = pair.monitor[side].trainings;
      last[side] = -1;
    }
    if (last[side] >= 0) {
      flits++;
      if (vc != (last[side] + 1) % kChannels) {
        if (!breaks)
          first_break = side_name(side) + text_of(" sent credit_vc %lld after %lld", vc, last[side]);
        breaks++;
      }
    }
    last[side] = vc;
  }
};

bool count_delta(LinkPair& pair, int side, unsigned index, uint32_t before, uint32_t* delta) {
  uint32_t value = 0;
  bool ok = read_count(pair, side, index, &value);
  *delta = value - before;
  return ok;
}

}  // namespace

// B's channel 0 has a message open at A's core reset with kept slots still to come,
// and channel 1 one whose only missing word is the empty TLAST word. After the restart
// B drops both rests, then fills A's channel 0 buffer while A's port takes nothing.
int test_restart_drop_credit(Checks& checks, uint64_t seed, bool trace) {
  LinkPair pair(checks, options(seed, trace, "restart_drop_credit"));
  if (!bring_up(pair, "training")) return 1;
  light(pair.source[0][kChannels - 1], 0.05);

  // Channel 0 of B stops after the first or second word of a 16-slot message
  Source& open = pair.source[1][0];
  open.config = SourceConfig();
  open.config.enabled = true;
  open.config.slot_choices = {16};
  bool started = pair.run_until([&] { return open.accepted_messages >= 2 && open.accepted_beats % 4 == 1; }, 40000);
  open.config.valid_prob = 0.0;
  pair.run_cycles(50);
  int words = int(open.accepted_beats % 4);
  int remaining = 16 - 4 * words;
  checks.check(started && words > 0, "open message on B ch0",
               text_of("%lld of 4 words accepted, %lld kept slots still to come", words, remaining));

  // Channel 1 of B: four slots without TLAST, then the long pause
  Source& closing = pair.source[1][1];
  open_message(closing, 4);
  bool taken = pair.run_until([&] { return closing.accepted_beats >= 1; }, 20000);
  checks.check(taken, "open message on B ch1", "four slots accepted, the empty TLAST word withheld");
  pair.run_cycles(3000);

  uint32_t empty_before = 0, dropped_before = 0;
  bool readable = read_count(pair, 1, CLL_CNT_TX_EMPTY_MESSAGES, &empty_before) &&
                  read_count(pair, 1, CLL_CNT_TX_FRESH_DROPPED, &dropped_before);

  pair.sink[0][0].ready_prob = 0.0;
  core_reset(pair, 0);
  if (!relink(pair, checks)) return 1;

  // The rest of both messages, then single-word messages of four slots on channel 0
  open.config.slot_choices = {4};
  open.config.valid_prob = 1.0;
  closing.config.enabled = false;
  closing.config.empty_last_prob = 0.0;
  closing.force_offer = true;
  uint64_t messages_before = open.accepted_messages, base = 0;
  bool closed = pair.run_until(
      [&] {
        if (open.accepted_messages > messages_before) base = open.accepted_slots;
        return open.accepted_messages > messages_before;
      },
      20000);
  checks.check(closed, "rest of B ch0 message taken", closed ? "TLAST word accepted" : "rest not accepted");
  pair.run_cycles(15000);
  uint64_t fresh = open.accepted_slots - base;

  // A was reset, so its channel 0 buffer is empty and the whole of it is credit
  checks.check(closed && fresh == uint64_t(kRxVcSlots), "credit after the dropped rest",
               text_of("B ch0 took %lld slots of new messages while A ch0 delivered nothing, expected "
                       "RX_VC_SLOTS = %lld, with %lld kept slots of the open message dropped",
                       (long long)fresh, kRxVcSlots, remaining));

  uint32_t overflows = 0;
  bool counted = read_count(pair, 0, CLL_CNT_RX_BUFFER_OVERFLOWS, &overflows);
  checks.check(counted && overflows == 0, "no channel buffer overflow at A", text_of("%lld overflows", overflows));

  uint32_t empty = 0, dropped = 0;
  readable = count_delta(pair, 1, CLL_CNT_TX_EMPTY_MESSAGES, empty_before, &empty) && readable;
  readable = count_delta(pair, 1, CLL_CNT_TX_FRESH_DROPPED, dropped_before, &dropped) && readable;
  checks.check(readable && empty == 0, "dropped TLAST word is no empty message",
               text_of("B empty messages +%lld, expected +0", empty));
  checks.check(readable && dropped == 1, "one restart drop counted",
               text_of("B messages dropped at restart +%lld, expected +1", dropped));

  pair.sink[0][0].ready_prob = 1.0;
  pair.drain(300000);
  pair.finish();
  return 0;
}

// B's channel 0 port takes nothing while A sends words of 4 and 1 slots without TLAST
// and pauses. B shows the first four slots as a word without TLAST when A's core is reset.
int test_truncate_presented(Checks& checks, uint64_t seed, bool trace) {
  LinkPair pair(checks, options(seed, trace, "truncate_presented"));
  if (!bring_up(pair, "training")) return 1;
  light(pair.source[1][0], 0.05);

  Sink& port = pair.sink[1][0];
  port.ready_prob = 0.0;
  Source& source = pair.source[0][0];
  open_message(source, 5);
  bool taken = pair.run_until([&] { return source.accepted_beats >= 2; }, 20000);
  pair.run_cycles(3000);
  bool shown = port.holding() && port.held_slots() == 4 && !port.held_last();
  checks.check(taken && shown, "word on offer at B ch0",
               text_of("TVALID %lld with %lld slots and TLAST %lld, expected four slots without TLAST",
                       port.holding(), port.held_slots(), port.held_last()));

  uint32_t truncated_before = 0;
  bool readable = read_count(pair, 1, CLL_CNT_RX_TRUNCATED, &truncated_before);

  // The reset ends the open message at the source too, so it starts no new one until the link is up
  light(source, 0.3);
  source.config.max_slots = 6;
  source.config.enabled = false;
  core_reset(pair, 0);

  // B's channel 0 credit fields after the restart, as they leave B
  int fields = 0, last_field = -1;
  pair.corrupt_hook = [&](const FlitInfo& info) {
    if (info.side != 1 || info.lcw.credit_vc != 0 || pair.core_in_reset(0)) return false;
    if (int(info.lcw.credit) != last_field && fields < 8) {
      checks.note(text_of("B sends ch0 credit %lld (limit %lld slots) at %lld ns", info.lcw.credit,
                          4 * info.lcw.credit, (long long)(info.time / 1000)));
      fields++;
    }
    last_field = info.lcw.credit;
    return false;
  };
  if (!relink(pair, checks)) return 1;

  // The port stays stalled past the cut, then A's new messages follow on channel 0
  pair.run_cycles(3000);
  port.ready_prob = 1.0;
  uint64_t words = port.words;
  source.config.enabled = true;
  int shown_words = 0;
  pair.run_until(
      [&] {
        if (port.words > words + uint64_t(shown_words) && shown_words < 6) {
          shown_words++;
          checks.note(text_of("B ch0 word %lld taken: %lld slots, message so far %lld slots", shown_words,
                              port.last_slots, (long long)(port.message.size() / kSlotBytes)));
        }
        return false;
      },
      6000);
  pair.corrupt_hook = nullptr;
  checks.check(port.words > words, "B ch0 moves again", text_of("%lld words taken after the stall", port.words - words));
  checks.note(text_of("A ch0 accepted %lld messages and %lld slots in all, B's last ch0 credit field %lld",
                      (long long)source.accepted_messages, (long long)source.accepted_slots, last_field));

  pair.drain(300000);
  uint32_t truncated = 0;
  readable = count_delta(pair, 1, CLL_CNT_RX_TRUNCATED, truncated_before, &truncated) && readable;
  checks.check(readable && truncated == 1 && pair.board[0][0].truncated == 1, "message truncated once",
               text_of("B truncated messages +%lld, scoreboard %lld, expected 1", truncated,
                       (long long)pair.board[0][0].truncated));
  pair.finish();
  return 0;
}

// B holds slots of A's channel 0, a word on offer among them, when A's core is reset.
// After the restart A sends four-slot messages while B's port still takes nothing.
int test_restart_rebase_held(Checks& checks, uint64_t seed, bool trace) {
  LinkPair pair(checks, options(seed, trace, "restart_rebase_held"));
  if (!bring_up(pair, "training")) return 1;
  light(pair.source[1][0], 0.05);

  Sink& port = pair.sink[1][0];
  port.ready_prob = 0.0;
  Source& source = pair.source[0][0];
  source.config = SourceConfig();
  source.config.enabled = true;
  source.config.slot_choices = {1, 5, 7, 9, 13};
  source.config.max_messages = 30;
  pair.run_until([&] { return source.accepted_messages >= 30; }, 40000);
  pair.run_cycles(3000);
  uint64_t delivered_before = pair.delivered_slots[1];

  core_reset(pair, 0);
  if (!relink(pair, checks)) return 1;

  source.config = SourceConfig();
  source.config.enabled = true;
  source.config.slot_choices = {4};
  uint64_t base = source.accepted_slots;
  pair.run_cycles(15000);
  uint64_t fresh = source.accepted_slots - base;
  uint32_t overflows = 0;
  bool counted = read_count(pair, 1, CLL_CNT_RX_BUFFER_OVERFLOWS, &overflows);

  source.config.enabled = false;
  port.ready_prob = 1.0;
  pair.drain(300000);
  uint64_t total = source.accepted_slots - base;
  uint64_t after = pair.delivered_slots[1] - delivered_before;
  long long held = (long long)after - (long long)total;

  // The rebase makes A's credit RX_VC_SLOTS less the old slots still at B, rounded down to four
  long long floor4 = ((kRxVcSlots - held) / 4) * 4;
  checks.check(counted && overflows == 0, "no channel buffer overflow at B", text_of("%lld overflows", overflows));
  checks.check(held >= 0 && (long long)fresh + held <= kRxVcSlots, "old and new slots within the buffer",
               text_of("%lld old slots held at B, %lld new slots taken, RX_VC_SLOTS %lld", held, (long long)fresh,
                       kRxVcSlots));
  checks.check((long long)fresh >= floor4, "credit after the rebase",
               text_of("%lld new slots taken, expected at least %lld", (long long)fresh, floor4));
  pair.finish();
  return 0;
}

// A message open at A's packer, its last slot held, across a lane reset and retrain of A,
// and another across a degrade. Each empty TLAST word comes after the link is up again.
int test_hold_across_retrain(Checks& checks, uint64_t seed, bool trace) {
  LinkPair pair(checks, options(seed, trace, "hold_across_retrain"));
  if (!bring_up(pair, "training")) return 1;
  light(pair.source[1][0], 0.05);
  light(pair.source[0][kChannels - 1], 0.05);

  Source& source = pair.source[0][0];
  open_message(source, 6);
  bool taken = pair.run_until([&] { return source.accepted_beats >= 2; }, 20000);
  pair.run_cycles(2000);
  Sink& port = pair.sink[1][0];
  uint64_t words = port.words;
  checks.check(taken && words == 1 && !port.message.empty(), "message open at B ch0",
               text_of("%lld words taken at B ch0, expected the first four slots alone", (long long)words));

  CreditRotation rotation;
  pair.corrupt_hook = [&](const FlitInfo& info) {
    rotation.flit(pair, info);
    return false;
  };
  uint32_t empty_before = 0;
  bool readable = read_count(pair, 0, CLL_CNT_TX_EMPTY_MESSAGES, &empty_before);
  pair.set_lane_reset(0, true);
  for (int i = 0; i < 30; i++) pair.step_to_lane_edge(0);
  pair.set_lane_reset(0, false);
  if (!relink(pair, checks)) return 1;

  pair.run_cycles(2000);
  source.config.empty_last_prob = 0.0;
  source.force_offer = true;
  uint64_t closes = source.empty_closes;
  bool closed = pair.run_until([&] { return source.empty_closes > closes; }, 20000);
  pair.run_cycles(2000);
  checks.check(closed && pair.board[0][0].delivered >= 1 && port.message.empty(), "message closed after retrain",
               text_of("empty TLAST word taken %lld, B ch0 messages delivered %lld", closed,
                       (long long)pair.board[0][0].delivered));

  // Again across a degrade: B's receive lane from A's last lane is lost
  open_message(source, 6);
  uint64_t beats = source.accepted_beats;
  taken = pair.run_until([&] { return source.accepted_beats >= beats + 2; }, 20000);
  pair.run_cycles(2000);
  uint64_t delivered = pair.board[0][0].delivered;
  checks.check(taken && !port.message.empty(), "second message open at B ch0", "first four slots delivered");
  uint64_t trainings = pair.monitor[0].trainings;
  pair.channel[0].lost[kLanes - 1] = true;
  bool degraded = pair.run_until(
      [&] { return pair.monitor[0].trainings > trainings && pair.link_up() && pair.monitor[0].width() < kLanes; },
      4 * kTrainCycles);
  checks.check(degraded, "degrade",
               text_of("width A->B x%lld, B->A x%lld", pair.monitor[0].width(), pair.monitor[1].width()));
  if (!degraded) return 1;
  pair.run_cycles(2000);
  source.config.empty_last_prob = 0.0;
  source.force_offer = true;
  closes = source.empty_closes;
  closed = pair.run_until([&] { return source.empty_closes > closes; }, 20000);
  pair.run_cycles(2000);
  checks.check(closed && pair.board[0][0].delivered == delivered + 1 && port.message.empty(),
               "message closed after degrade",
               text_of("empty TLAST word taken %lld, B ch0 messages delivered +%lld", closed,
                       (long long)(pair.board[0][0].delivered - delivered)));

  uint32_t empty = 0;
  readable = count_delta(pair, 0, CLL_CNT_TX_EMPTY_MESSAGES, empty_before, &empty) && readable;
  checks.check(readable && empty == 0, "closing word is no empty message", text_of("A empty messages +%lld", empty));
  pair.corrupt_hook = nullptr;
  checks.check(rotation.flits > 1000 && rotation.breaks == 0, "credit field rotation",
               text_of("%lld flits checked, %lld out of turn over NUM_VC %lld", (long long)rotation.flits,
                       (long long)rotation.breaks, kChannels) +
                   (rotation.breaks ? ", first: " + rotation.first_break : ""));
  pair.drain(300000);
  pair.finish();
  return 0;
}

// A's channel 0 takes a complete three-slot message and then words with no kept slot and
// no TLAST, while the other channels of A have backlog
int test_null_word_wait(Checks& checks, uint64_t seed, bool trace) {
  LinkPair pair(checks, options(seed, trace, "null_word_wait"));
  if (!bring_up(pair, "training")) return 1;
  light(pair.source[1][0], 0.05);
  for (int vc = 1; vc < kChannels; vc++) {
    pair.source[0][vc].config = SourceConfig();
    pair.source[0][vc].config.enabled = true;
  }
  pair.run_cycles(3000);

  constexpr int kNullWords = 4000;
  Source& source = pair.source[0][0];
  source.config = SourceConfig();
  source.config.enabled = true;
  source.config.slot_choices = {3};
  source.config.max_messages = source.accepted_messages + 1;
  uint64_t accepted_at = 0;
  bool taken = pair.run_until(
      [&] {
        if (source.accepted_messages == 0) return false;
        source.config.null_words = kNullWords;
        accepted_at = pair.now();
        return true;
      },
      20000);
  uint64_t delivered_at = 0;
  uint64_t delivered = pair.board[0][0].delivered;
  pair.run_until(
      [&] {
        if (!delivered_at && pair.board[0][0].delivered > delivered) delivered_at = pair.now();
        return delivered_at != 0 && source.config.null_words == 0;
      },
      40000);

  // One round robin turn over the channels and the way to B take well under 2 us at x4
  long long wait_ns = delivered_at ? (long long)((delivered_at - accepted_at) / 1000) : -1;
  checks.check(taken && delivered_at && wait_ns < 2000, "message sent while null words follow",
               text_of("three-slot message delivered %lld ns after its TLAST word, %lld null words offered "
                       "after it over %lld ns, expected within 2000 ns",
                       wait_ns, kNullWords, (long long)(kNullWords * kCorePeriod / 1000)));
  pair.drain(300000);
  pair.finish();
  return 0;
}

// Messages of 17 to 1100 slots on A's channel 0, some larger than B's channel buffer and one
// past the 1024-slot wrap of the counters, while B's port takes a word at random
int test_long_message(Checks& checks, uint64_t seed, bool trace) {
  LinkPair pair(checks, options(seed, trace, "long_message"));
  if (!bring_up(pair, "training")) return 1;
  light(pair.source[1][0], 0.05);
  light(pair.source[0][kChannels - 1], 0.2);

  uint32_t long_before = 0;
  bool readable = read_count(pair, 0, CLL_CNT_TX_LONG_MESSAGES, &long_before);
  Source& source = pair.source[0][0];
  source.config = SourceConfig();
  source.config.enabled = true;
  source.config.slot_choices = {17, 40, 130, 600, 1100};
  source.config.max_messages = 10;
  Sink& port = pair.sink[1][0];
  port.max_message_slots = 1100;
  port.ready_prob = 0.5;
  bool sent = pair.run_until([&] { return source.accepted_messages >= 10; }, 200000);
  pair.drain(300000);

  uint32_t long_count = 0;
  readable = count_delta(pair, 0, CLL_CNT_TX_LONG_MESSAGES, long_before, &long_count) && readable;
  checks.check(sent && readable && long_count == 10, "long messages counted",
               text_of("A long messages +%lld for 10 messages of 17 to 1100 slots", long_count));
  uint32_t overflows = 0;
  bool counted = read_count(pair, 1, CLL_CNT_RX_BUFFER_OVERFLOWS, &overflows);
  checks.check(counted && overflows == 0, "no channel buffer overflow at B", text_of("%lld overflows", overflows));
  pair.finish();
  return 0;
}

// B's channel 0 port stalls with two or three words of an open message from A, and is
// released at a sweep of times around B's restart after A's core reset, so the word that
// holds the newest slot leaves before, during or after the cut
int test_truncate_race(Checks& checks, uint64_t seed, bool trace) {
  LinkPair pair(checks, options(seed, trace, "truncate_race"));
  if (!bring_up(pair, "training")) return 1;
  light(pair.source[1][0], 0.05);

  Sink& port = pair.sink[1][0];
  Source& source = pair.source[0][0];
  uint32_t truncated_before = 0;
  bool readable = read_count(pair, 1, CLL_CNT_RX_TRUNCATED, &truncated_before);

  // Offsets of the release from B's first flit on the wire, which follows B's restart by
  // about 10 core cycles. The first round only measures the time from A's reset to it.
  std::vector<int> offsets = {100000};
  for (int offset = -44; offset <= 16; offset += 2) offsets.push_back(offset);
  uint64_t calibration = 0;
  int rounds = 0, stalled = 0;
  std::string actual;
  for (size_t round = 0; round < offsets.size(); round++) {
    port.ready_prob = 0.0;
    open_message(source, round % 2 ? 9 : 13);
    uint64_t beats = source.accepted_beats;
    bool taken = pair.run_until([&] { return source.accepted_beats >= beats + 3; }, 20000);
    pair.run_cycles(2000);
    if (taken && port.holding() && port.held_slots() == 4 && !port.held_last()) stalled++;

    light(source, 0.3);
    source.config.max_slots = 6;
    source.config.enabled = false;
    uint64_t trainings = pair.monitor[1].trainings;
    core_reset(pair, 0);
    uint64_t released = pair.core_cycles(0);
    uint64_t anchor = 0;
    int offset = offsets[round];
    uint64_t target = round ? released + calibration + uint64_t(int64_t(offset)) : UINT64_MAX;
    long long actual_offset = 0;
    bool up = pair.run_until(
        [&] {
          if (!anchor && pair.monitor[1].trainings > trainings) anchor = pair.core_cycles(0);
          if (port.ready_prob == 0.0 && pair.core_cycles(0) >= target) {
            port.ready_prob = 1.0;
            actual_offset = (long long)pair.core_cycles(0) - (long long)(released + calibration);
          }
          return anchor != 0 && pair.link_up();
        },
        kTrainCycles);
    if (!up) {
      checks.check(false, "retrain", text_of("no new training in round %lld", (long long)round));
      return 1;
    }
    if (!round) {
      calibration = anchor - released;
      checks.note(text_of("B's first flit on the wire %lld core cycles after A's reset ended", (long long)calibration));
    } else {
      rounds++;
      if (rounds <= 3 || round + 1 == offsets.size())
        actual += text_of("%lld ", actual_offset - (long long)(anchor - released - calibration));
    }
    port.ready_prob = 1.0;
    source.config.enabled = true;
    pair.run_cycles(3000);
    source.config.enabled = false;
    pair.run_cycles(2000);
  }
  checks.note("release against B's first flit in the first and last rounds (core cycles): " + actual);
  checks.check(stalled == int(offsets.size()), "word on offer at each reset",
               text_of("%lld of %lld rounds had four slots without TLAST on offer at B ch0", stalled,
                       (long long)offsets.size()));

  pair.drain(300000);
  uint32_t truncated = 0;
  readable = count_delta(pair, 1, CLL_CNT_RX_TRUNCATED, truncated_before, &truncated) && readable;
  checks.check(readable && truncated == offsets.size() && pair.board[0][0].truncated == offsets.size(),
               "one truncation per reset",
               text_of("B truncated messages +%lld, scoreboard %lld, for %lld resets", truncated,
                       (long long)pair.board[0][0].truncated, (long long)offsets.size()));
  pair.finish();
  return 0;
}

// B's channel 0 takes two whole messages while the link retrains after A's core reset,
// so at the restart they sit complete in B's flit buffers and no message is open
int test_restart_drop_whole(Checks& checks, uint64_t seed, bool trace) {
  LinkPair pair(checks, options(seed, trace, "restart_drop_whole"));
  if (!bring_up(pair, "training")) return 1;
  light(pair.source[0][kChannels - 1], 0.05);
  pair.run_cycles(3000);

  uint32_t dropped_before = 0;
  bool readable = read_count(pair, 1, CLL_CNT_TX_FRESH_DROPPED, &dropped_before);
  core_reset(pair, 0);
  bool training = pair.run_until([&] { return !pair.monitor[1].in_flits(); }, 20000);

  Source& source = pair.source[1][0];
  source.config = SourceConfig();
  source.config.enabled = true;
  source.config.slot_choices = {4};
  source.config.max_messages = 2;
  uint64_t link_ups = pair.monitor[1].trainings;
  bool taken = pair.run_until([&] { return source.accepted_messages >= 2; }, 20000);
  checks.check(training && taken && pair.monitor[1].trainings == link_ups, "two messages taken in training",
               taken ? "both TLAST words accepted before B's first flit" : "not accepted");
  if (!relink(pair, checks)) return 1;

  light(source, 0.3);
  pair.run_cycles(6000);
  uint32_t dropped = 0;
  readable = count_delta(pair, 1, CLL_CNT_TX_FRESH_DROPPED, dropped_before, &dropped) && readable;
  checks.check(readable && dropped == 1, "restart drop counted",
               text_of("B messages dropped at restart +%lld, expected +1 for a restart that drops anything", dropped));
  pair.drain(300000);
  checks.check(pair.board[1][0].lost == 2, "flit buffers emptied",
               text_of("%lld of B's ch0 messages not delivered, expected the 2 in its flit buffers",
                       (long long)pair.board[1][0].lost));
  pair.finish();
  return 0;
}

// After A's core reset the first ten flits from A that carry channel 0's credit field
// fail their CRC at B. B's channel 0 source offers words from B's first flit on.
int test_restart_credit_lost(Checks& checks, uint64_t seed, bool trace) {
  LinkPair pair(checks, options(seed, trace, "restart_credit_lost"));
  if (!bring_up(pair, "training")) return 1;
  light(pair.source[0][kChannels - 1], 0.05);
  pair.run_cycles(2000);

  constexpr int kLost = 10;
  uint64_t trainings[kSides] = {pair.monitor[0].trainings, pair.monitor[1].trainings};
  int lost = 0;
  uint64_t good_arrival = 0;
  pair.corrupt_hook = [&](const FlitInfo& info) {
    if (info.side != 0 || info.lcw.credit_vc != 0 || pair.monitor[0].trainings <= trainings[0]) return false;
    if (lost < kLost) {
      lost++;
      return true;
    }
    if (!good_arrival) good_arrival = pair.receive_time(0, info);
    return false;
  };
  core_reset(pair, 0);

  Source& source = pair.source[1][0];
  size_t sent_before = pair.board[1][0].sent.size();
  bool enabled = pair.run_until(
      [&] {
        if (pair.monitor[1].trainings > trainings[1]) light(source, 1.0);
        return source.config.enabled;
      },
      kTrainCycles);
  bool up = enabled && pair.run_until([&] { return pair.link_up() && good_arrival; }, kTrainCycles);
  pair.run_cycles(4000);
  pair.corrupt_hook = nullptr;

  uint64_t first_taken = pair.board[1][0].sent.size() > sent_before ? pair.board[1][0].sent[sent_before].first_time : 0;
  checks.check(up && lost == kLost, "credit fields lost after the restart",
               text_of("%lld flits from A with channel 0's credit field failed at B", lost));
  checks.check(first_taken && first_taken > good_arrival, "no word before a good credit field",
               text_of("B ch0 took its first word at %lld ns, A's first good ch0 credit field reached B's PHY at "
                       "%lld ns",
                       (long long)(first_taken / 1000), (long long)(good_arrival / 1000)));
  pair.drain(300000);
  pair.finish();
  return 0;
}

// B's channel 0 port stalls through two core resets of A. At the first, B has four slots
// of an open message on offer. Between them A sends two whole messages and opens one more
// with eight slots at B. After the second restart A sends four-slot messages.
int test_double_restart(Checks& checks, uint64_t seed, bool trace) {
  LinkPair pair(checks, options(seed, trace, "double_restart"));
  if (!bring_up(pair, "training")) return 1;
  light(pair.source[1][0], 0.05);

  Sink& port = pair.sink[1][0];
  port.ready_prob = 0.0;
  Source& source = pair.source[0][0];
  uint32_t truncated_before = 0;
  bool readable = read_count(pair, 1, CLL_CNT_RX_TRUNCATED, &truncated_before);
  uint64_t delivered_before = pair.delivered_slots[1];

  // First session: four slots on offer and the fifth held at A
  open_message(source, 5);
  bool opened = pair.run_until([&] { return source.accepted_beats >= 2; }, 20000);
  pair.run_cycles(2000);
  source.config.enabled = false;
  core_reset(pair, 0);
  if (!relink(pair, checks)) return 1;

  // Second session: two whole messages, then nine slots with the last one held
  source.config = SourceConfig();
  source.config.enabled = true;
  source.config.slot_choices = {4};
  source.config.max_messages = source.accepted_messages + 2;
  uint64_t messages = source.accepted_messages;
  opened = pair.run_until([&] { return source.accepted_messages >= messages + 2; }, 20000) && opened;
  open_message(source, 9);
  uint64_t beats = source.accepted_beats;
  opened = pair.run_until([&] { return source.accepted_beats >= beats + 3; }, 20000) && opened;
  pair.run_cycles(2000);
  checks.check(opened, "open messages at both resets", "5 and 9 slots, the last one held at A each time");
  source.config.enabled = false;
  core_reset(pair, 0);
  if (!relink(pair, checks)) return 1;

  source.config = SourceConfig();
  source.config.enabled = true;
  source.config.slot_choices = {4};
  uint64_t base = source.accepted_slots;
  pair.run_cycles(15000);
  uint64_t fresh = source.accepted_slots - base;
  uint32_t overflows = 0;
  bool counted = read_count(pair, 1, CLL_CNT_RX_BUFFER_OVERFLOWS, &overflows);

  source.config.enabled = false;
  port.ready_prob = 1.0;
  pair.drain(300000);
  uint64_t total = source.accepted_slots - base;
  long long held = (long long)(pair.delivered_slots[1] - delivered_before) - (long long)total;
  long long floor4 = ((kRxVcSlots - held) / 4) * 4;
  checks.check(counted && overflows == 0, "no channel buffer overflow at B", text_of("%lld overflows", overflows));
  checks.check(held == 20 && (long long)fresh == floor4, "credit after the second rebase",
               text_of("%lld old slots held at B (expected 4 + 8 + 8 = 20), %lld new slots taken, expected %lld",
                       held, (long long)fresh, floor4));

  uint32_t truncated = 0;
  readable = count_delta(pair, 1, CLL_CNT_RX_TRUNCATED, truncated_before, &truncated) && readable;
  checks.check(readable && truncated == 2 && pair.board[0][0].truncated == 2, "two truncations",
               text_of("B truncated messages +%lld, scoreboard %lld, expected 2", truncated,
                       (long long)pair.board[0][0].truncated));
  pair.finish();
  return 0;
}

}  // namespace tb

// Credit loop at the ports, slot by slot, with every channel of A backlogged

#include <algorithm>
#include <cstdio>

#include "case_tests.h"
#include "cll_regs.h"

#ifndef TB_RX_VC_SLOTS
#define TB_RX_VC_SLOTS 512
#endif

namespace tb {

using namespace cases;

namespace {

constexpr int kRxVcSlots = TB_RX_VC_SLOTS;
constexpr uint64_t kWarmCycles = 4000;
constexpr uint64_t kWindowCycles = 10000;

struct Spread {
  uint64_t count = 0, least = UINT64_MAX, most = 0;
  double sum = 0;
  void add(uint64_t value) {
    count++;
    sum += double(value);
    least = std::min(least, value);
    most = std::max(most, value);
  }
  std::string text() const {
    if (!count) return "no samples";
    char line[160];
    std::snprintf(line, sizeof(line), "%.1f / %.1f / %.1f ns over %llu", double(least) / 1000,
                  sum / double(count) / 1000, double(most) / 1000, (unsigned long long)count);
    return line;
  }
};

// Times in ps of each slot of one channel, by its index in the channel's stream
struct SlotTimes {
  std::vector<uint64_t> accepted;   // A's slave port edge
  std::vector<uint64_t> sent;       // last lane word of its flit at A's PHY transmit port
  std::vector<uint64_t> received;   // that word sampled at B's PHY receive port
  std::vector<uint64_t> delivered;  // B's master port edge
  std::vector<uint64_t> returned;   // last lane word at B's PHY transmit port of the first flit whose credit covers it
  std::vector<uint64_t> arrived;    // that word sampled at A's PHY receive port
  uint64_t field = kRxVcSlots / 4;  // B's credit field, unwrapped
  bool offered = false;
  uint64_t offered_since = 0;
};

struct LoopResult {
  Spread pack, out, unpack, credit_return, back, port_wait, after_credit, loop;
  std::vector<uint64_t> word_after_credit;  // ps from its covering credit at A's PHY to each word taken
  uint64_t cycles = 0, waits = 0, credit_waits = 0, slots = 0;
  uint32_t credit_stalls = 0;
  bool stalls_read = false;
  uint64_t full_flits = 0, new_flits = 0;
  uint64_t early_fields = 0;
  std::string first_early;
  double round_trip_min = 0, round_trip_max = 0;
};

uint64_t ps_of_cycles(uint64_t cycles) { return cycles * kCorePeriod; }

// One run of the backlog with A's channels all open. A channel delay of zero keeps the harness default.
bool loop_run(Checks& checks, uint64_t seed, bool trace, const uint64_t delay_ps[kSides], const std::string& name,
              LoopResult* result) {
  PairOptions setup = options(seed, trace, "credit_loop");
  for (int side = 0; side < kSides; side++)
    if (delay_ps[side]) setup.channel_delay_ps[side] = delay_ps[side];
  LinkPair pair(checks, setup);
  SlotTimes slots[kChannels];
  uint64_t start = UINT64_MAX, end = UINT64_MAX;
  auto in_window = [&](uint64_t time) { return time >= start && time < end; };

  pair.flit_observer = [&](const FlitInfo& info, bool corrupted, uint64_t received) {
    if (corrupted) return;
    if (info.side == 0 && info.is_new && info.lcw.slot_vc < kChannels) {
      SlotTimes& times = slots[info.lcw.slot_vc];
      for (unsigned k = 0; k < info.lcw.slot_count; k++) {
        times.sent.push_back(info.time);
        times.received.push_back(received);
      }
      if (in_window(info.time)) {
        result->new_flits++;
        result->full_flits += info.lcw.slot_count == cll_ref::kSlots;
      }
    }
    if (info.side == 1 && info.lcw.credit_vc < kChannels) {
      SlotTimes& times = slots[info.lcw.credit_vc];
      times.field += (info.lcw.credit - times.field) & 255;
      uint64_t covered = 4 * times.field - kRxVcSlots;
      while (times.returned.size() < covered) {
        size_t slot = times.returned.size();
        // A field may cover only slots that have left B's master port
        if (slot >= times.delivered.size()) {
          if (!result->early_fields++)
            result->first_early = "ch" + std::to_string(info.lcw.credit_vc) + " slot " + std::to_string(slot) +
                                  " covered by credit " + std::to_string(info.lcw.credit) + " before delivery";
        }
        times.returned.push_back(info.time);
        times.arrived.push_back(received);
      }
    }
  };

  pair.master_observer = [&](int side, int vc, int count, uint64_t time) {
    if (side != 1) return;
    for (int k = 0; k < count; k++) slots[vc].delivered.push_back(time);
  };

  // A word waits for credit at the PHY when the slots it needs are not covered by a field sampled by now
  pair.slave_observer = [&](int side, int vc, bool valid, bool ready, int count, uint64_t time) {
    if (side != 0 || !valid) return;
    SlotTimes& times = slots[vc];
    if (!times.offered) {
      times.offered = true;
      times.offered_since = time;
    }
    int64_t need = int64_t(times.accepted.size()) + count - kRxVcSlots;
    bool covered = need <= 0 || (int64_t(times.arrived.size()) >= need && times.arrived[size_t(need - 1)] <= time);
    if (in_window(time)) {
      result->cycles++;
      if (!ready) {
        result->waits++;
        result->credit_waits += !covered;
      }
    }
    if (!ready) return;
    if (need > 0 && int64_t(times.arrived.size()) >= need && in_window(time)) {
      uint64_t arrival = times.arrived[size_t(need - 1)];
      if (times.offered_since <= arrival) result->port_wait.add(time - arrival);
      result->after_credit.add(time - arrival);
      result->word_after_credit.push_back(time - arrival);
    }
    for (int k = 0; k < count; k++) times.accepted.push_back(time);
    times.offered = false;
  };

  if (!bring_up(pair, "training, " + name)) return false;
  for (int vc = 0; vc < kChannels; vc++) {
    pair.source[0][vc].config = SourceConfig();
    pair.source[0][vc].config.enabled = true;
    pair.source[0][vc].config.slot_choices = {4, 8, 12, 16};
    pair.source[1][vc].config = SourceConfig();
    pair.source[1][vc].config.enabled = true;
    pair.source[1][vc].config.valid_prob = 0.05;
  }
  pair.set_ready_prob(1.0);
  pair.run_cycles(kWarmCycles);
  uint32_t stalls_before = 0, stalls_after = 0;
  bool read_before = read_count(pair, 0, CLL_CNT_TX_CREDIT_STALLS, &stalls_before);
  start = pair.now();
  pair.run_cycles(kWindowCycles);
  end = pair.now();
  bool read_after = read_count(pair, 0, CLL_CNT_TX_CREDIT_STALLS, &stalls_after);
  result->stalls_read = read_before && read_after;
  result->credit_stalls = stalls_after - stalls_before;
  pair.run_cycles(2000);

  // Each slot accepted in the window, through every step that has happened for it
  for (int vc = 0; vc < kChannels; vc++) {
    const SlotTimes& times = slots[vc];
    for (size_t n = 0; n < times.accepted.size(); n++) {
      if (!in_window(times.accepted[n])) continue;
      if (n >= times.arrived.size() || n >= times.delivered.size()) break;
      result->slots++;
      result->pack.add(times.sent[n] - times.accepted[n]);
      result->out.add(times.received[n] - times.sent[n]);
      result->unpack.add(times.delivered[n] - times.received[n]);
      if (times.returned[n] >= times.delivered[n]) result->credit_return.add(times.returned[n] - times.delivered[n]);
      result->back.add(times.arrived[n] - times.returned[n]);
      result->loop.add(times.arrived[n] - times.accepted[n]);
    }
  }
  result->round_trip_min = double(pair.rtt_min);
  result->round_trip_max = double(pair.rtt_max);

  pair.flit_observer = nullptr;
  pair.master_observer = nullptr;
  pair.slave_observer = nullptr;
  pair.drain(400000);
  pair.finish();
  return true;
}

void report(Checks& checks, const std::string& name, const LoopResult& result) {
  const uint64_t flit_ps = flit_time_ps(kLanes);
  char line[400];
  std::snprintf(line, sizeof(line), "%s: round trip at the PHY ports %.1f to %.1f ns", name.c_str(),
                result.round_trip_min / 1000, result.round_trip_max / 1000);
  checks.note(line);
  checks.note(name + ", least / mean / most per slot:");
  checks.note("  A's slave port to its flit at A's PHY transmit port: " + result.pack.text());
  checks.note("  A's PHY transmit port to B's PHY receive port: " + result.out.text());
  checks.note("  B's PHY receive port to B's master port: " + result.unpack.text());
  checks.note("  B's master port to the first covering credit at B's PHY transmit port: " + result.credit_return.text());
  checks.note("  B's PHY transmit port to A's PHY receive port: " + result.back.text());
  checks.note("  A's slave port to that credit at A's PHY receive port: " + result.loop.text());
  checks.note("  A's PHY receive port to the acceptance of a word offered before its credit arrived: " +
              result.port_wait.text());
  checks.note("  A's PHY receive port to the acceptance of any word that needed that credit: " +
              result.after_credit.text());
  uint64_t prompt = 0;
  for (uint64_t after : result.word_after_credit) prompt += after <= result.after_credit.least + kCorePeriod;
  std::snprintf(line, sizeof(line),
                "  %llu of %llu words taken within a core cycle of the least delay after their credit, "
                "%u credit stall cycles counted by A (TX_CREDIT_STALLS) over %llu cycles",
                (unsigned long long)prompt, (unsigned long long)result.word_after_credit.size(), result.credit_stalls,
                (unsigned long long)kWindowCycles);
  checks.note(line);

  // A port waits for credit once the loop outlasts the channel buffer at the channel's share of the link
  double share = double(cll_ref::kSlots) / double(kChannels);
  double lasts = double(kRxVcSlots) / share * double(flit_ps) / 1000;
  std::snprintf(line, sizeof(line), "  %d slots last %.1f ns at %.2f slots per flit time", kRxVcSlots, lasts, share);
  checks.note(line);
  if (result.credit_stalls && result.after_credit.count) {
    std::snprintf(line, sizeof(line),
                  "  the ports waited for credit, so the least delay after credit (%.1f ns) is A's receive path, "
                  "and the loop with it is %.1f / %.1f / %.1f ns",
                  double(result.after_credit.least) / 1000,
                  double(result.loop.least + result.after_credit.least) / 1000,
                  (result.loop.sum / double(result.loop.count) + double(result.after_credit.least)) / 1000,
                  double(result.loop.most + result.after_credit.least) / 1000);
    checks.note(line);
  } else {
    checks.note("  no port waited for credit, so the delay after credit is not A's receive path");
  }
  std::snprintf(line, sizeof(line),
                "  A's ports waited in %.1f%% of port cycles with TVALID, %.1f%% with credit not yet at the PHY; "
                "%llu of %llu new data flits full",
                result.cycles ? 100.0 * double(result.waits) / double(result.cycles) : 0.0,
                result.cycles ? 100.0 * double(result.credit_waits) / double(result.cycles) : 0.0,
                (unsigned long long)result.full_flits, (unsigned long long)result.new_flits);
  checks.note(line);
}

}  // namespace

// Each slot from A's slave port to B's master port and back as credit, first over the
// harness channel, then over a channel set for the specification's 400 ns round trip.
int test_credit_loop(Checks& checks, uint64_t seed, bool trace) {
  const uint64_t flit_ps = flit_time_ps(kLanes);
  const uint64_t harness_delay[kSides] = {};
  LoopResult base;
  if (!loop_run(checks, seed, trace, harness_delay, "harness channel", &base)) return 1;
  report(checks, "harness channel", base);

  // The freed count reaches a field of its channel within NUM_VC flits written, and the
  // lane FIFO queue holds at most four flits. We allow four core cycles more for the
  // freed count and the clock crossing, which have no figure of their own.
  uint64_t bound = uint64_t(kChannels + 4) * flit_ps + ps_of_cycles(4);
  char text[200];
  std::snprintf(text, sizeof(text), "most %.1f ns against %.1f ns, %llu slots", double(base.credit_return.most) / 1000,
                double(bound) / 1000, (unsigned long long)base.credit_return.count);
  checks.check(base.credit_return.count > 1000 && base.credit_return.most <= bound, "credit return at B", text);
  checks.check(base.early_fields == 0, "no credit ahead of delivery",
               std::to_string(base.early_fields) + " slots" +
                   (base.early_fields ? ", first: " + base.first_early : std::string()));
  checks.check(base.after_credit.count > 1000, "port delay after credit measured",
               std::to_string(base.after_credit.count) + " words");
  checks.check(base.stalls_read, "TX_CREDIT_STALLS read", "");

  // The same run with the channel shortened to the specification's round trip. The lane
  // clock edges make the round trip move in steps, so a scratch run checks each setting.
  uint64_t trim = base.round_trip_min > 404000 ? uint64_t(base.round_trip_min - 404000) / 2 : 0;
  uint64_t delay[kSides];
  for (int attempt = 0; attempt < 4; attempt++) {
    for (int side = 0; side < kSides; side++)
      delay[side] = PairOptions().channel_delay_cycles * kLanePeriod - trim;
    Checks scratch;
    scratch.quiet_passes = true;
    LoopResult trial;
    bool ran = loop_run(scratch, seed, false, delay, "round trip setting", &trial);
    checks.check(ran && scratch.failed() == 0, "round trip setting run",
                 std::to_string(scratch.failed()) + " failed checks");
    if (!ran) break;
    if (trial.round_trip_min < 400000)
      trim -= std::min(trim, uint64_t(2000));
    else if (trial.round_trip_min > 408000)
      trim += 2000;
    else
      break;
  }
  LoopResult short_run;
  if (!loop_run(checks, seed, false, delay, "400 ns round trip", &short_run)) return 1;
  report(checks, "400 ns round trip", short_run);
  std::snprintf(text, sizeof(text), "least %.1f ns, channel delay %.1f ns each way", short_run.round_trip_min / 1000,
                double(delay[0]) / 1000);
  checks.check(short_run.round_trip_min >= 400000 && short_run.round_trip_min <= 408000, "round trip 400 to 408 ns",
               text);
  std::snprintf(text, sizeof(text), "most %.1f ns against %.1f ns", double(short_run.credit_return.most) / 1000,
                double(bound) / 1000);
  checks.check(short_run.credit_return.count > 1000 && short_run.credit_return.most <= bound,
               "credit return at B, 400 ns round trip", text);
  return 0;
}

}  // namespace tb

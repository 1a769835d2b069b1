// Time stepping of the two instances and the per-edge checks

#include "link_pair.h"

#include <algorithm>
#include <cstdio>
#include <cstdlib>
#include <cstring>

#if VM_COVERAGE
#include "verilated_cov.h"
#endif

namespace tb {

namespace {

template <typename Wide>
void put_bytes(Wide& wide, size_t offset, const uint8_t* source, size_t count) {
  for (size_t i = 0; i < count; i++) {
    size_t byte = offset + i;
    uint32_t& word = wide[byte / 4];
    unsigned shift = unsigned(byte % 4) * 8;
    word = (word & ~(0xFFu << shift)) | (uint32_t(source[i]) << shift);
  }
}

template <typename Wide>
void get_bytes(const Wide& wide, size_t offset, uint8_t* target, size_t count) {
  for (size_t i = 0; i < count; i++) {
    size_t byte = offset + i;
    target[i] = uint8_t(wide[byte / 4] >> (unsigned(byte % 4) * 8));
  }
}

template <typename Scalar>
void set_bit(Scalar& value, int bit, bool on) {
  if (on)
    value = Scalar(value | (Scalar(1) << bit));
  else
    value = Scalar(value & ~(Scalar(1) << bit));
}

template <typename Scalar>
bool get_bit(Scalar value, int bit) {
  return (value >> bit) & 1;
}

constexpr size_t kCaptureRing = 1u << 16;

// A good idle flit pulls the receiver's NAK front back once it has passed the
// receive pipeline, and a NAK already on its way out may still name a number
// beyond it. The NAK check therefore counts the idle this long after arrival.
constexpr uint64_t kIdleSettle = 500000;  // ps

}  // namespace

LinkPair::LinkPair(Checks& checks_in, const PairOptions& options_in)
    : checks(checks_in), options(options_in), rng(options_in.seed) {
  context_ = std::make_unique<VerilatedContext>();
  context_->randReset(2);
  context_->randSeed(int(options.seed & 0x7fffffff));
  context_->fatalOnError(false);
  context_->errorLimit(1000000);
  context_->assertOn(true);
#ifdef TB_TRACE
  if (options.trace) context_->traceEverOn(true);
#endif
  model_[0] = std::make_unique<LinkModel>(std::make_shared<Vcll_link>(context_.get(), "A"));
#ifdef TB_MODEL_B
  model_[1] = std::make_unique<LinkModel>(std::make_shared<Vcll_link_b>(context_.get(), "B"));
#else
  model_[1] = std::make_unique<LinkModel>(std::make_shared<Vcll_link>(context_.get(), "B"));
#endif
#ifdef TB_TRACE
  if (options.trace)
    for (int side = 0; side < kSides; side++) {
      trace_[side] = std::make_unique<VerilatedFstC>();
      model_[side]->trace(trace_[side].get(), 99);
      std::string name = options.trace_prefix + (side ? "_b.fst" : "_a.fst");
      trace_[side]->open(name.c_str());
    }
#endif

  // Clock phases differ per seed
  std::uniform_int_distribution<uint64_t> core_phase(0, kCorePeriod - 1);
  std::uniform_int_distribution<uint64_t> lane_phase(0, kLanePeriod - 1);
  for (int side = 0; side < kSides; side++) {
    domains_[side * 2] = {side, false, kCorePeriod / 2, 0, 0, false, 0};
    domains_[side * 2 + 1] = {side, true, kLanePeriod / 2, 0, 0, false, 0};
    domains_[side * 2].phase = kCorePeriod + core_phase(rng);
    domains_[side * 2 + 1].phase = kLanePeriod + lane_phase(rng);
  }
  for (auto& domain : domains_) domain.next = domain.phase;

  for (int side = 0; side < kSides; side++) {
    uint64_t base = options.channel_delay_ps[side] ? options.channel_delay_ps[side]
                                                   : options.channel_delay_cycles * kLanePeriod;
    channel[side].setup(base, options.skew[side], options.reversed[side], &rng);
    monitor[side].setup(side, side ? options.replay_depth_b : options.replay_depth, kChannels);
    monitor[side].debug = std::getenv("TB_DEBUG") != nullptr;
    monitor[side].replay_log2 = __builtin_ctz(unsigned(kReplayDepth[side]));
    monitor[side].reorder_log2 = __builtin_ctz(unsigned(kReorderDepth[side]));
    monitor[side].on_flit = [this](const FlitInfo& info) { on_flit(info); };
    monitor[side].on_error = [this](int sender, const std::string& text) {
      if (monitor[sender].errors <= 10)
        std::printf("     wire %s->%s at %.3f us: %s\n", sender ? "B" : "A", sender ? "A" : "B",
                    double(now_) * 1e-6, text.c_str());
    };
    monitor[side].on_training_flags = [this](int, uint8_t flags) {
      if (flags & cll_ref::kTsFreshAck) wire_cover.fresh_ack++;
      if (flags & cll_ref::kTsFresh) {
        monitor[0].restart_pending = true;
        monitor[1].restart_pending = true;
      }
    };
    capture_[side].resize(kCaptureRing);
    for (int vc = 0; vc < kChannels; vc++) {
      source[side][vc].setup(side, vc, options.seed, &board[side][vc], &rng);
      sink[side][vc].setup(side, vc, &rng);
    }
  }

#if VM_COVERAGE
  // Named by the path from the repository root, where annotation looks for the source
  auto insert = [this](uint32_t* count, int line, const char* name) {
    VerilatedCovContext* cover = context_->coveragep();
    cover->_inserti(count);
    cover->_insertf("dv/tb/link_pair.cpp", line);
    cover->_insertp("hier", "tb", "page", "v_user/harness", "comment", name);
  };
  insert(&wire_cover.span_every_channel, __LINE__, "cp_span_every_channel");
  insert(&wire_cover.nak_from_idle, __LINE__, "cp_nak_from_idle");
  insert(&wire_cover.credit_lost_at_zero, __LINE__, "cp_credit_lost_at_zero");
  insert(&wire_cover.empty_word_close, __LINE__, "cp_empty_word_close");
  insert(&wire_cover.stored_run_release, __LINE__, "cp_stored_run_release");
  insert(&wire_cover.credit_512, __LINE__, "cp_credit_512");
  insert(&wire_cover.sent_wrap, __LINE__, "cp_sent_wrap");
  insert(&wire_cover.fresh_ack, __LINE__, "cp_fresh_ack");
  insert(&wire_cover.corrected_then_clean, __LINE__, "cp_corrected_then_clean");
  insert(&wire_cover.renak_several, __LINE__, "cp_renak_several");
  insert(&wire_cover.stale_replay_old, __LINE__, "cp_wire_stale_replay_old");
  insert(&wire_cover.ack_behind_resume, __LINE__, "cp_wire_ack_behind_resume");
#ifdef TB_BUILD_NAME
  // One point per shipped build, which run.sh names when the configuration is one
#define TB_STRING(name) #name
#define TB_BUILD_LABEL(name) "cp_build_" TB_STRING(name)
  insert(&wire_cover.build_passed, __LINE__, TB_BUILD_LABEL(TB_BUILD_NAME));
#endif
#endif

  // Known inputs before the first evaluation
  for (int side = 0; side < kSides; side++) {
    LinkModel* model = model_[side].get();
    model->clk_i = 0;
    model->lane_clk_i = 0;
    model->s_axis_tvalid_i = 0;
    model->s_axis_tlast_i = 0;
    model->m_axis_tready_i = 0;
    model->phy_rx_valid_i = 0;
    model->phy_lock_i = 0;
    model->phy_sig_det_i = 0;
    model->phy_rst_ack_i = 0;
    model->psel_i = 0;
    model->penable_i = 0;
    model->pwrite_i = 0;
    model->paddr_i = 0;
    model->pprot_i = 0;
    model->pwdata_i = 0;
    model->pstrb_i = 0;
    for (int i = 0; i < kChannels * kAxisBytes / 4; i++) model->s_axis_tdata_i[size_t(i)] = 0;
    for (int i = 0; i < kChannels * kAxisBytes / 32; i++) model->s_axis_tkeep_i[size_t(i)] = 0;
    for (int i = 0; i < kLanes * kWordBytes / 4; i++) model->phy_rx_data_i[size_t(i)] = 0;

    // Resets fall after the first evaluation, so the asynchronous reset sees an edge
    model->rst_ni = 1;
    model->lane_rst_ni = 1;
    eval(side);
    model->rst_ni = 0;
    model->lane_rst_ni = 0;
    eval(side);
  }
}

LinkPair::~LinkPair() {
  for (auto& model : model_) model->final();
#ifdef TB_TRACE
  for (auto& trace : trace_)
    if (trace) trace->close();
#endif
}

void LinkPair::eval(int side) {
  context_->time(now_);
  model_[side]->eval();
#ifdef TB_TRACE
  if (trace_[side]) trace_[side]->dump(now_);
#endif
}

void LinkPair::violation(const std::string& text) {
  reset_violations++;
  if (violation_log.size() < 20) violation_log.push_back(std::to_string(now_ / 1000) + " ns: " + text);
}

// One simulation time step: every clock edge that falls on the earliest time

void LinkPair::step() {
  uint64_t time = UINT64_MAX;
  for (const auto& domain : domains_) time = std::min(time, domain.next);
  now_ = time;

  bool touched[kSides] = {}, rising_side[kSides] = {};
  bool rising[4] = {};
  for (int i = 0; i < 4; i++)
    if (domains_[i].next == time && !domains_[i].level) {
      rising[i] = true;
      pre_edge(domains_[i]);
    }
  for (int i = 0; i < 4; i++) {
    Domain& domain = domains_[i];
    if (domain.next != time) continue;
    domain.level = !domain.level;
    LinkModel* model = model_[domain.side].get();
    if (domain.lane)
      model->lane_clk_i = domain.level;
    else
      model->clk_i = domain.level;
    touched[domain.side] = true;
    if (rising[i]) {
      domain.rising++;
      rising_side[domain.side] = true;
    }
  }
  for (int side = 0; side < kSides; side++)
    if (touched[side]) eval(side);
  for (int i = 0; i < 4; i++)
    if (rising[i]) post_edge(domains_[i]);
  for (int side = 0; side < kSides; side++)
    if (rising_side[side]) eval(side);
  for (auto& domain : domains_)
    if (domain.next == time) domain.next += domain.half;

  if (context_->errorCount() > 0) throw TestAbort("RTL assertion failed (see the message above)");
  if (context_->gotFinish()) throw TestAbort("RTL called $finish");
}

void LinkPair::pre_edge(const Domain& domain) {
  if (domain.lane)
    sample_lane(domain.side);
  else
    sample_core(domain.side);
}

void LinkPair::post_edge(const Domain& domain) {
  if (domain.lane)
    drive_lane(domain.side);
  else
    drive_core(domain.side);
}

// Core domain: AXI handshakes, master port checks, APB, reset rules

void LinkPair::sample_core(int side) {
  LinkModel* model = model_[side].get();
  const char* name = side ? "B" : "A";
  bool in_reset = core_reset_[side];

  // Verilator models an asynchronous reset by its falling edge. A reset
  // synchronizer that starts low from random initial state gives no edge, so
  // the flops behind it only clear on the first clock edge. The reset rules
  // are therefore checked from the third edge on.
  bool settled = domains_[side * 2].rising >= 2;

  // The logic stays in reset for two edges of the synchronizer after the input rises
  if (core_reset_[side])
    core_since_release_[side] = 0;
  else
    core_since_release_[side]++;
  bool logic_reset = core_logic_in_reset(side);
  core_port_rules(side);

  for (int vc = 0; vc < kChannels; vc++) {
    bool ready = get_bit(model->s_axis_tready_o, vc) && settled;
    bool valid_out = get_bit(model->m_axis_tvalid_o, vc) && settled;
    if (logic_reset && ready)
      violation(std::string(name) + " s_axis_tready_o[" + std::to_string(vc) + "] high in core reset");
    if (logic_reset && valid_out)
      violation(std::string(name) + " m_axis_tvalid_o[" + std::to_string(vc) + "] high in core reset");
    if (in_reset) continue;

    Source& src = source[side][vc];
    if (slave_observer) slave_observer(side, vc, src.valid(), ready, __builtin_popcount(src.keep_slots()), now_);
    if (src.valid() && ready) {
      credit_taken(side, vc, __builtin_popcount(src.keep_slots()));
      size_t before = board[side][vc].sent.size();
      uint64_t closes = src.empty_closes, slots = src.accepted_slots;
      src.accept(now_);
      if (src.empty_closes > closes) wire_cover.empty_word_close++;
      if (src.accepted_slots / 1024 > slots / 1024 && !credit_cover_off_) wire_cover.sent_wrap++;
      if (board[side][vc].sent.size() > before) monitor[side].pack->expect(vc, board[side][vc].sent.back().bytes);
      idle_cycles_ = 0;
    }

    uint8_t data[kAxisBytes];
    uint8_t keep[kAxisBytes / 8];
    get_bytes(model->m_axis_tdata_o, size_t(vc) * kAxisBytes, data, kAxisBytes);
    get_bytes(model->m_axis_tkeep_o, size_t(vc) * kAxisBytes / 8, keep, kAxisBytes / 8);
    bool last = get_bit(model->m_axis_tlast_o, vc);
    Sink& snk = sink[side][vc];
    bool first_word = snk.message.empty();
    snk.truncation_allowed = board[1 - side][vc].truncations_allowed > 0;
    std::string text;
    bool done = false;
    bool moved = snk.sample(valid_out, data, keep, last, &text, &done);
    if (!text.empty()) {
      board[1 - side][vc].errors++;
      std::printf("     %.3f us: %s\n", double(now_) * 1e-6, text.c_str());
    }
    if (!moved) continue;
    idle_cycles_ = 0;
    delivered_words[side]++;
    delivered_slots[side] += uint64_t(snk.last_slots);
    if (master_observer) master_observer(side, vc, snk.last_slots, now_);

    // Latency probe on the first word of a message at the measured side
    if (measure_latency && side == latency_side && first_word && valid_out) {
      MessageHeader header = parse_header(data);
      uint64_t key = (uint64_t(1 - side) << 40) | (uint64_t(vc) << 32) | header.index;
      auto probe = probes_.find(key);
      if (header.valid && probe != probes_.end()) {
        uint64_t captured = capture_time(1 - side, probe->second);
        if (captured != UINT64_MAX)
          latencies.push_back(
              int(core_edges_until(side, visible_since_[side][vc]) - core_edges_until(side, captured)));
        else
          latency_unmatched++;
        probes_.erase(probe);
      }
    }
    visible_[side][vc] = false;

    if (done) {
      std::string error;
      if (!board[1 - side][vc].deliver(snk.message, &error))
        std::printf("     %.3f us: %s m_axis ch%d: %s\n", double(now_) * 1e-6, name, vc, error.c_str());
      snk.message.clear();
    }
  }

  if (logic_reset && model->pready_o && settled) violation(std::string(name) + " pready_o high in core reset");
  if (logic_reset && model->irq_o && settled) violation(std::string(name) + " irq_o high in core reset");
  if (!in_reset) apb[side].sample(model);
}

void LinkPair::drive_core(int side) {
  LinkModel* model = model_[side].get();
  bool in_reset = core_reset_[side];

  for (int vc = 0; vc < kChannels; vc++) {
    bool valid_out = get_bit(model->m_axis_tvalid_o, vc);
    if (valid_out && !visible_[side][vc]) visible_since_[side][vc] = now_;
    visible_[side][vc] = valid_out;

    Source& src = source[side][vc];
    src.drive(now_);
    set_bit(model->s_axis_tvalid_i, vc, src.valid());
    set_bit(model->s_axis_tlast_i, vc, src.valid() && src.last());
    if (src.valid()) {
      put_bytes(model->s_axis_tdata_i, size_t(vc) * kAxisBytes, src.data(), kAxisBytes);
      uint8_t keep[kAxisBytes / 8];
      for (int k = 0; k < kAxisSlots; k++) {
        uint8_t fill = ((src.keep_slots() >> k) & 1) ? 0xFF : 0x00;
        keep[2 * k] = fill;
        keep[2 * k + 1] = fill;
      }
      put_bytes(model->s_axis_tkeep_i, size_t(vc) * kAxisBytes / 8, keep, kAxisBytes / 8);
    }
    sink[side][vc].drive();
    set_bit(model->m_axis_tready_i, vc, in_reset || sink[side][vc].ready);
  }
  apb[side].drive(model, in_reset);

  if (side == 0) {
    bool busy = false;
    for (int s = 0; s < kSides; s++)
      for (int vc = 0; vc < kChannels; vc++)
        busy = busy || source[s][vc].config.enabled || board[s][vc].undelivered() > 0;
    if (busy && ++idle_cycles_ > options.watchdog_cycles)
      throw TestAbort("watchdog: no AXI transfer for " + std::to_string(options.watchdog_cycles) +
                      " core cycles with traffic pending");
    if (!busy) idle_cycles_ = 0;
  }
}

// Lane domain: PHY transmit words into the channel, receive words out of it

void LinkPair::sample_lane(int side) {
  LinkModel* model = model_[side].get();
  const char* name = side ? "B" : "A";

  unsigned valid_mask = 0;
  LaneWord words[kLanes];
  for (int lane = 0; lane < kLanes; lane++) {
    if (get_bit(model->phy_tx_valid_o, lane)) valid_mask |= 1u << lane;
    get_bytes(model->phy_tx_data_o, size_t(lane) * kWordBytes, words[lane].data(), kWordBytes);
  }
  bool settled = domains_[side * 2 + 1].rising >= 2;
  if (lane_reset_[side])
    lane_since_release_[side] = 0;
  else
    lane_since_release_[side]++;
  if (lane_logic_in_reset(side) && valid_mask && settled)
    violation(std::string(name) + " phy_tx_valid_o high in lane reset");
  // A core reset reaches the lane side through a synchronizer and the PHY
  // register, so three lane edges after it asserts are not judged, even where
  // the reset is shorter
  bool core_reset_seen = true;
  if (core_logic_in_reset(side)) core_reset_seen = ++core_reset_lane_cycles_[side] > 3;
  if (core_reset_[side] && core_reset_seen && valid_mask)
    violation(std::string(name) + " phy_tx_valid_o high in core reset");
  if (!core_reset_[side] && core_logic_in_reset(side) && core_reset_seen && valid_mask && settled)
    violation(std::string(name) + " phy_tx_valid_o high while the core leaves reset");
  lane_port_rules(side, valid_mask);
  if (settled) phy_handshake_rules(side, words, valid_mask);
  if (valid_mask || monitor[side].in_flits()) {
    uint64_t column = channel[side].push(words, valid_mask, now_);
    // Words from the random initial state, before the reset has taken hold, are not judged
    if (settled)
      monitor[side].column(words, valid_mask, column, now_);
    else
      monitor[side].quiet_column();
  } else {
    monitor[side].quiet_column();
  }

  // Receive words taken at this edge
  for (int lane = 0; lane < kLanes; lane++)
    if ((presented_mask_[side] >> lane) & 1) record_capture(1 - side, presented_column_[side][lane], now_);

  // The reset request is not looked at while the lane logic is in reset
  for (int lane = 0; lane < kLanes; lane++) {
    bool request = get_bit(model->phy_rst_req_o, lane) && settled;
    uint64_t resets = phy[side][lane].resets;
    phy[side][lane].step(request, channel[1 - side].lost[lane], lane_reset_[side] || !settled, core_reset_[side],
                         core_logic_in_reset(side));
    if (phy[side][lane].resets != resets) channel[1 - side].phy_reset(lane, now_);
  }
}

void LinkPair::drive_lane(int side) {
  LinkModel* model = model_[side].get();
  LaneWord words[kLanes];
  unsigned mask = 0;
  uint64_t columns[kLanes] = {};
  channel[1 - side].deliver(now_, words, &mask, columns);
  presented_mask_[side] = mask;
  for (int lane = 0; lane < kLanes; lane++) {
    presented_column_[side][lane] = columns[lane];
    if ((mask >> lane) & 1) put_bytes(model->phy_rx_data_i, size_t(lane) * kWordBytes, words[lane].data(), kWordBytes);
    set_bit(model->phy_rx_valid_i, lane, (mask >> lane) & 1);
    const PhyLane& phy_lane = phy[side][lane];
    set_bit(model->phy_lock_i, lane, phy_lane.lock && !phy_lane.lock_forced_low);
    set_bit(model->phy_sig_det_i, lane, !channel[1 - side].lost[lane] && !phy_lane.signal_forced_low);
    set_bit(model->phy_rst_ack_i, lane, phy_lane.ack);
  }
}

void LinkPair::record_capture(int sender, uint64_t column, uint64_t time) {
  Capture& entry = capture_[sender][column % kCaptureRing];
  if (entry.column != column) {
    entry.column = column;
    entry.time = time;
  } else {
    entry.time = std::max(entry.time, time);
  }
}

uint64_t LinkPair::capture_time(int sender, uint64_t column) const {
  const Capture& entry = capture_[sender][column % kCaptureRing];
  return entry.column == column ? entry.time : UINT64_MAX;
}

// The partner takes a word at the lane edge after the one at which it arrived.
// Every lane is counted, which is right at full width.
uint64_t LinkPair::receive_time(int sender, const FlitInfo& info) const {
  uint64_t arrive = info.time + *std::max_element(channel[sender].delay, channel[sender].delay + kLanes);
  const Domain& lane = domains_[(1 - sender) * 2 + 1];
  uint64_t edge = arrive <= lane.phase ? lane.phase
                                       : lane.phase + (arrive - lane.phase + kLanePeriod - 1) / kLanePeriod * kLanePeriod;
  return edge + kLanePeriod;
}

uint64_t LinkPair::core_edges_until(int side, uint64_t time) const {
  const Domain& domain = domains_[side * 2];
  if (time < domain.phase) return 0;
  return (time - domain.phase) / kCorePeriod + 1;
}

// Wire events: latency probes, round trip, relink after a partner reset

void LinkPair::on_flit(const FlitInfo& info) {
  int sender = info.side;
  sent_flits[sender]++;
  bool corrupt = corrupt_hook && corrupt_hook(info);
  const ErrorConfig& errors = channel[sender].errors;
  if (burst_left_[sender] > 0) {
    burst_left_[sender]--;
    corrupt = true;
  } else if ((errors.flit_corrupt_rate > 0 &&
              std::uniform_real_distribution<double>(0.0, 1.0)(rng) < errors.flit_corrupt_rate) ||
             (errors.flit_share > 0 && double(corrupted[sender]) < errors.flit_share * double(sent_flits[sender]) &&
              rng() % 16 == 0)) {
    std::uniform_int_distribution<int> length(errors.flit_burst_min, errors.flit_burst_max);
    burst_left_[sender] = length(rng) - 1;
    corrupt = true;
  }
  if (corrupt && channel[sender].corrupt_columns(info.first_column, info.last_column)) corrupted[sender]++;
  cover_flit(info, corrupt);
  if (flit_observer) flit_observer(info, corrupt, receive_time(sender, info));
  credit_field(info);
  if (corrupt || channel[sender].damaged(info.first_column, info.last_column))
    failed_flits_[sender]++;
  else if (!info.lcw.is_data)
    idle_marks_[sender].push_back({receive_time(sender, info) + kIdleSettle, failed_flits_[sender]});

  if (info.is_new) {
    int vc = info.lcw.slot_vc;
    if (vc < kChannels) {
      bool starts = !in_message_[sender][vc];
      if (measure_latency && sender == 1 - latency_side && starts) {
        MessageHeader header = parse_header(info.flit);
        int first_word = std::min(kAxisSlots, header.slots);
        if (header.valid && info.lcw.slot_count >= first_word)
          probes_[(uint64_t(sender) << 40) | (uint64_t(vc) << 32) | header.index] = info.last_column;
      }
      int count = info.lcw.slot_count;
      in_message_[sender][vc] = count > 0 && !((info.lcw.slot_last >> (count - 1)) & 1);
    }
    if (sender == 0) {
      rtt_sent_valid_[info.lcw.seq] = true;
      rtt_sent_time_[info.lcw.seq] = info.time;
    }
  }

  // Acks from B cover A's flits
  if (sender == 1 && !monitor[0].restart_pending) {
    uint16_t ack = info.lcw.ack;
    uint64_t delay = *std::min_element(channel[1].delay, channel[1].delay + kLanes);
    if (cll_ref::seq_diff(ack, rtt_last_ack_) < cll_ref::kSeqHalf) {
      for (uint16_t seq = cll_ref::seq_add(rtt_last_ack_, 1); seq != cll_ref::seq_add(ack, 1);
           seq = cll_ref::seq_add(seq, 1))
        if (rtt_sent_valid_[seq]) {
          rtt_sent_valid_[seq] = false;
          uint64_t rtt = info.time + delay - rtt_sent_time_[seq];
          rtt_min = std::min(rtt_min, rtt);
          rtt_max = std::max(rtt_max, rtt);
          rtt_samples++;
        }
      rtt_last_ack_ = ack;
    }
  }

  // Partner ack checks, once both directions run on the same sequence epoch
  int partner = 1 - sender;
  if (!monitor[partner].restart_pending && !monitor[sender].restart_pending) {
    std::string text;
    if (!monitor[partner].wire.on_partner_ack(info.lcw.ack, &text)) {
      monitor[partner].errors++;
      if (monitor[partner].errors <= 10) std::printf("     wire ack check: %s\n", text.c_str());
    }
    auto& marks = idle_marks_[partner];
    while (!marks.empty() && marks.front().first <= info.first_time) {
      failed_before_idle_[partner] = marks.front().second;
      marks.pop_front();
    }
    uint64_t failed = failed_flits_[partner] - failed_before_idle_[partner];
    if (!monitor[partner].wire.on_partner_nak(info.lcw.ack, info.lcw.nak_seq, info.lcw.nak_gbn,
                                              kReorderDepth[sender], failed, &text)) {
      monitor[partner].errors++;
      if (monitor[partner].errors <= 10)
        std::printf("     wire NAK check at %.3f us: %s\n", double(now_) * 1e-6, text.c_str());
    }
  }

  // First flit after a partner reset ends the window in which messages may be lost
  if (monitor[sender].trainings > relink_trainings_[sender])
    for (int vc = 0; vc < kChannels; vc++)
      if (board[sender][vc].loss_open && !core_reset_[partner]) {
        board[sender][vc].loss_open = false;
        board[sender][vc].loss_before = std::max(board[sender][vc].loss_before, info.time);
      }
}

void LinkPair::cover_flit(const FlitInfo& info, bool corrupt) {
  int sender = info.side, partner = 1 - sender;
  const cll_ref::Lcw& lcw = info.lcw;

  // Every channel has had a message continue into a later flit
  if (info.is_new && lcw.slot_vc < kChannels && lcw.slot_count > 0 &&
      !((lcw.slot_last >> (lcw.slot_count - 1)) & 1)) {
    spanned_[sender][lcw.slot_vc] = true;
    bool all = true;
    for (int vc = 0; vc < kChannels; vc++) all = all && spanned_[sender][vc];
    if (all) wire_cover.span_every_channel++;
  }

  // A lost data flit followed only by idle flits, and then NAKed
  if (corrupt && info.is_new) {
    nak_watch_[sender] = lcw.seq;
    idle_only_[sender] = true;
  } else if (!corrupt && lcw.is_data && lcw.seq != nak_watch_[sender]) {
    idle_only_[sender] = false;
  }
  if (!corrupt && nak_watch_[partner] >= 0 && lcw.nak_seq != lcw.ack && lcw.nak_seq == nak_watch_[partner]) {
    if (idle_only_[partner]) wire_cover.nak_from_idle++;
    nak_watch_[partner] = -1;
  }

  // A lost data flit whose successors are stored, released when its copy arrives
  if (corrupt && info.is_new) {
    run_watch_[sender] = lcw.seq;
    run_stored_[sender] = 0;
  } else if (!corrupt && lcw.is_data && run_watch_[sender] >= 0) {
    if (lcw.seq != run_watch_[sender]) {
      run_stored_[sender] += info.is_new;
    } else {
      if (run_stored_[sender] >= 2) wire_cover.stored_run_release++;
      run_watch_[sender] = -1;
    }
  }

  // A credit field lost while its channel has no credit left at the partner
  if (lcw.credit_vc < kChannels && !credit_cover_off_) {
    int vc = lcw.credit_vc;
    uint64_t sent = source[partner][vc].accepted_slots;
    if (!corrupt) {
      // The whole receive buffer of 512 slots available, as at start-up
      if (((4u * lcw.credit - sent) & 1023) == 512) wire_cover.credit_512++;
      credit_field_[sender][vc] = lcw.credit;
      credit_known_[sender][vc] = true;
    } else if (credit_known_[sender][vc]) {
      if (((4u * credit_field_[sender][vc] - sent) & 1023) == 0) wire_cover.credit_lost_at_zero++;
    }
  }
}

// Resets

void LinkPair::set_core_reset(int side, bool asserted) {
  core_reset_[side] = asserted;
  if (asserted) credit_cover_off_ = true;
  model_[side]->rst_ni = !asserted;
  int partner = 1 - side;
  if (asserted) {
    port_rules_reset(side);
    for (auto& lane : handshake_[side]) lane = Handshake();
    quiet_columns_[side] = UINT64_MAX / 2;
    quiet_since_[side] = now_;
    training_open_[side] = false;
    core_reset_lane_cycles_[side] = 0;
    for (int vc = 0; vc < kChannels; vc++) {
      source[side][vc].abort_message();
      if (!sink[side][vc].message.empty())
        checks.note(std::string(side ? "B" : "A") + " m_axis ch" + std::to_string(vc) +
                    ": partial message dropped by its own reset");
      sink[side][vc].reset();
      board[partner][vc].loss_open = true;
    }
    relink_trainings_[partner] = monitor[partner].trainings;
    monitor[0].pack_enabled = false;
    monitor[1].pack_enabled = false;
    for (auto& valid : rtt_sent_valid_) valid = false;
    rtt_last_ack_ = 1023;
  } else if (released_once_[side]) {
    for (int vc = 0; vc < kChannels; vc++) {
      board[side][vc].loss_before = now_;
      board[side][vc].truncations_allowed++;
    }
  }
  if (!asserted) released_once_[side] = true;
  eval(side);
}

void LinkPair::step_to_core_edge(int side) {
  uint64_t count = domains_[side * 2].rising;
  while (domains_[side * 2].rising == count) step();
}

void LinkPair::step_to_lane_edge(int side) {
  uint64_t count = domains_[side * 2 + 1].rising;
  while (domains_[side * 2 + 1].rising == count) step();
}

void LinkPair::access_now(int side, ApbOp* op) {
  LinkModel* model = model_[side].get();
  for (int vc = 0; vc < kChannels; vc++) {
    Source& src = source[side][vc];
    if (!src.valid()) {
      src.force_offer = true;
      src.drive(now_);
    }
    set_bit(model->s_axis_tvalid_i, vc, src.valid());
    set_bit(model->s_axis_tlast_i, vc, src.valid() && src.last());
    put_bytes(model->s_axis_tdata_i, size_t(vc) * kAxisBytes, src.data(), kAxisBytes);
    uint8_t keep[kAxisBytes / 8];
    for (int k = 0; k < kAxisSlots; k++) {
      uint8_t fill = ((src.keep_slots() >> k) & 1) ? 0xFF : 0x00;
      keep[2 * k] = fill;
      keep[2 * k + 1] = fill;
    }
    put_bytes(model->s_axis_tkeep_i, size_t(vc) * kAxisBytes / 8, keep, kAxisBytes / 8);
    sink[side][vc].ready = true;
    set_bit(model->m_axis_tready_i, vc, true);
  }
  if (op) {
    apb[side].submit(op);
    apb[side].drive(model, core_reset_[side]);
  }
  eval(side);
}

void LinkPair::set_lane_reset(int side, bool asserted) {
  lane_reset_[side] = asserted;
  model_[side]->lane_rst_ni = !asserted;
  eval(side);
}

// Running

void LinkPair::run_cycles(uint64_t cycles) {
  uint64_t end = core_cycles(0) + cycles;
  while (core_cycles(0) < end) step();
}

bool LinkPair::run_until(const std::function<bool()>& done, uint64_t max_cycles) {
  uint64_t end = core_cycles(0) + max_cycles;
  while (!done()) {
    if (core_cycles(0) >= end) return false;
    step();
  }
  return true;
}

bool LinkPair::link_up(uint64_t min_flits) const {
  return monitor[0].in_flits() && monitor[1].in_flits() && monitor[0].session_flits >= min_flits &&
         monitor[1].session_flits >= min_flits;
}

bool LinkPair::wait_link_up(uint64_t max_cycles, const std::string& name) {
  uint64_t start = core_cycles(0);
  bool up = run_until([this] { return link_up(); }, max_cycles);
  char text[160];
  std::snprintf(text, sizeof(text), "%s after %llu core cycles, width A->B x%d, B->A x%d",
                up ? "link up" : "link not up", (unsigned long long)(core_cycles(0) - start), monitor[0].width(),
                monitor[1].width());
  return checks.check(up, name, text);
}

bool LinkPair::apb_read(int side, uint16_t address, uint32_t* data, bool* error, uint64_t max_cycles) {
  ApbOp op;
  op.address = address;
  apb[side].submit(&op);
  bool done = run_until([&op] { return op.done; }, max_cycles);
  if (!done) apb[side].drop();
  *data = op.rdata;
  *error = op.error;
  return done;
}

bool LinkPair::apb_write(int side, uint16_t address, uint32_t data, uint8_t strobe, bool* error,
                         uint64_t max_cycles) {
  ApbOp op;
  op.address = address;
  op.write = true;
  op.wdata = data;
  op.strobe = strobe;
  apb[side].submit(&op);
  bool done = run_until([&op] { return op.done; }, max_cycles);
  if (!done) apb[side].drop();
  *error = op.error;
  return done;
}

void LinkPair::enable_sources(bool on) {
  for (auto& per_side : source)
    for (auto& src : per_side) src.config.enabled = on;
}

void LinkPair::set_ready_prob(double prob) {
  for (auto& per_side : sink)
    for (auto& snk : per_side) snk.ready_prob = prob;
}

bool LinkPair::drain(uint64_t max_cycles) {
  enable_sources(false);
  auto settled = [this] {
    for (int side = 0; side < kSides; side++)
      for (int vc = 0; vc < kChannels; vc++)
        if (source[side][vc].busy() || board[side][vc].outstanding() > 0) return false;
    return true;
  };
  uint64_t end = core_cycles(0) + max_cycles;
  bool done = false;
  while (core_cycles(0) < end) {
    run_cycles(256);
    if (settled()) {
      done = true;
      break;
    }
  }
  // A little longer, so a duplicate or a late stray word shows up
  if (done) run_cycles(4000);
  return checks.check(done, "drain", done ? "every accepted message delivered" : "messages still missing");
}

void LinkPair::finish() {
  for (int side = 0; side < kSides; side++) {
    const char* direction = side ? "B->A" : "A->B";
    uint64_t delivered = 0, lost = 0, truncated = 0, errors = 0, accepted = 0, missing = 0;
    for (int vc = 0; vc < kChannels; vc++) {
      const ChannelScoreboard& sb = board[side][vc];
      delivered += sb.delivered;
      lost += sb.lost;
      truncated += sb.truncated;
      errors += sb.errors;
      accepted += sb.sent.size();
      missing += sb.outstanding();
      if (!sink[1 - side][vc].message.empty()) errors++;
    }
    char text[200];
    std::snprintf(text, sizeof(text), "%llu accepted, %llu delivered, %llu lost, %llu truncated, %llu missing",
                  (unsigned long long)accepted, (unsigned long long)delivered, (unsigned long long)lost,
                  (unsigned long long)truncated, (unsigned long long)missing);
    checks.check(errors == 0 && missing == 0, std::string("scoreboard ") + direction, text);
    checks.check(delivered > 0, std::string("traffic ") + direction, std::to_string(delivered) + " messages");

    const WireMonitor& wire = monitor[side];
    std::snprintf(text, sizeof(text),
                  "%llu flits (%llu new data, %llu idle, %llu replayed), %llu trainings, %llu empty columns, "
                  "%llu flits cut, %llu errors",
                  (unsigned long long)wire.flits, (unsigned long long)wire.new_data, (unsigned long long)wire.idle,
                  (unsigned long long)wire.replays, (unsigned long long)wire.trainings, (unsigned long long)wire.gaps,
                  (unsigned long long)wire.cut_flits, (unsigned long long)wire.errors);
    checks.check(wire.errors == 0 && wire.flits > 0, std::string("wire ") + direction, text);
  }

  for (const auto& line : violation_log) checks.note(line);
  checks.check(reset_violations == 0, "no transfer in reset",
               std::to_string(reset_violations) + " violations");

  uint64_t handshake = 0, overruns = 0;
  for (int side = 0; side < kSides; side++) {
    for (const auto& lane : phy[side]) handshake += lane.violations;
    overruns += channel[side].overruns;
  }
  checks.check(handshake == 0, "PHY reset handshake", std::to_string(handshake) + " requests withdrawn early");
  checks.check(overruns == 0, "channel delivery", std::to_string(overruns) + " overruns");
  checks.check(context_->errorCount() == 0, "RTL assertions",
               std::to_string(context_->errorCount()) + " errors");
  checks.note("port rules: " + std::to_string(credit_words_checked_) + " words checked against credit, least left " +
              (credit_words_checked_ ? std::to_string(least_credit_left_) : std::string("none")) + " slots, " +
              std::to_string(apb_transfers_checked_) + " APB transfers checked, " +
              std::to_string(handshakes_seen_) + " PHY reset handshakes, " + std::to_string(masks_judged_) +
              " trainings judged against their handshakes");
  if (rtt_samples)
    checks.note("round trip A->B->A at the PHY ports: " + std::to_string(double(rtt_min) / 1000) + " to " +
                std::to_string(double(rtt_max) / 1000) + " ns over " + std::to_string(rtt_samples) + " flits");

  // Trained, carried traffic both ways and passed the scoreboard and every other check so far
  if (checks.failed() == 0) wire_cover.build_passed++;
}

}  // namespace tb

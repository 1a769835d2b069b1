// Port rules of the interface specification, checked on both instances at every edge

#include <algorithm>
#include <cstdio>

#include "cll_regs.h"
#include "link_pair.h"

#ifndef TB_RX_VC_SLOTS
#define TB_RX_VC_SLOTS 512
#endif
#ifndef TB_B_RX_VC_SLOTS
#define TB_B_RX_VC_SLOTS TB_RX_VC_SLOTS
#endif

namespace tb {

namespace {

constexpr int kRxVcSlots[kSides] = {TB_RX_VC_SLOTS, TB_B_RX_VC_SLOTS};
constexpr unsigned kLaneMask = (1u << kLanes) - 1;

// A lane set in LANE_DISABLE goes quiet once its lane FIFO has drained.
// The FIFO holds a few flits of words, so we allow 64 lane cycles.
constexpr uint64_t kDisableDrain = 64 * kLanePeriod;

// The acknowledge crosses into the core and the dropped request back out, which
// takes a few cycles of each clock. We allow 16 lane cycles before calling the
// request held.
constexpr int kRequestDrop = 16;

// Lane cycles without a word on any lane that mark a retrain or detect. Lock and
// configure send on every enabled lane in every cycle, and a retrain alone lasts
// 24 core cycles.
constexpr uint64_t kQuietColumns = 8;

// irq_o follows IRQ_STATUS and IRQ_ENABLE through a register or two
constexpr int kIrqLag = 2;

struct RegisterRule {
  bool mapped = false;
  bool writable = false;
  uint32_t read_mask = 0;
};

RegisterRule register_rule(uint16_t address) {
  RegisterRule rule;
  if (address & 3) return rule;
  rule.mapped = true;
  if (address >= CLL_REG_COUNTER(0) && address <= CLL_REG_COUNTER(35)) {
    rule.writable = true;
    rule.read_mask = 0xFFFFFFFF;
    return rule;
  }
  switch (address) {
    case CLL_REG_ID:
    case CLL_REG_TIME:
    case CLL_REG_LOG_DATA:
      rule.read_mask = 0xFFFFFFFF;
      break;
    case CLL_REG_PARAM:
      rule.read_mask = CLL_PARAM_MAX_LANES_MASK | CLL_PARAM_NUM_VC_MASK;
      break;
    case CLL_REG_DEPTH:
      rule.read_mask = CLL_DEPTH_REPLAY_MASK | CLL_DEPTH_REORDER_MASK | CLL_DEPTH_RX_VC_SLOTS_MASK;
      break;
    case CLL_REG_STATUS:
      rule.read_mask = CLL_STATUS_STATE_MASK | CLL_STATUS_WIDTH_LOG2_MASK | CLL_STATUS_LANES_REVERSED_MASK |
                       kLaneMask << CLL_STATUS_LANE_LOCKED_SHIFT;
      break;
    case CLL_REG_SEQ_STATUS:
      rule.read_mask = CLL_SEQ_TX_NEXT_MASK | CLL_SEQ_TX_ACKED_MASK | CLL_SEQ_RX_EXPECTED_MASK;
      break;
    case CLL_REG_CONTROL:
      rule.writable = true;
      rule.read_mask = CLL_CONTROL_LINK_ENABLE_MASK | kLaneMask << CLL_CONTROL_LANE_DISABLE_SHIFT;
      break;
    case CLL_REG_REPLAY_TIMEOUT:
      rule.writable = true;
      rule.read_mask = CLL_REPLAY_TIMEOUT_MASK;
      break;
    case CLL_REG_REPLAY_LIMIT:
      rule.writable = true;
      rule.read_mask = CLL_REPLAY_LIMIT_MASK;
      break;
    case CLL_REG_RENAK_INTERVAL:
      rule.writable = true;
      rule.read_mask = CLL_RENAK_INTERVAL_MASK;
      break;
    case CLL_REG_TRAIN_TIMEOUT:
      rule.writable = true;
      rule.read_mask = CLL_TRAIN_TIMEOUT_MASK;
      break;
    case CLL_REG_RETRAIN_BAD_FLITS:
      rule.writable = true;
      rule.read_mask = CLL_RETRAIN_BAD_FLITS_MASK;
      break;
    case CLL_REG_IRQ_STATUS:
    case CLL_REG_IRQ_ENABLE:
      rule.writable = true;
      rule.read_mask = CLL_IRQ_ALL;
      break;
    case CLL_REG_LOG_STATUS:
      rule.writable = true;
      rule.read_mask = CLL_LOG_STATUS_COUNT_MASK | CLL_LOG_STATUS_OVERFLOW_MASK;
      break;
    default:
      rule.mapped = false;
  }
  return rule;
}

// Bytes of a write that its strobes let through
uint32_t merge(uint32_t old_value, uint32_t data, unsigned strobe) {
  uint32_t bytes = 0;
  for (int b = 0; b < 4; b++)
    if ((strobe >> b) & 1) bytes |= 0xFFu << (8 * b);
  return (old_value & ~bytes) | (data & bytes);
}

std::string hex(uint32_t value) {
  char text[16];
  std::snprintf(text, sizeof(text), "0x%08x", value);
  return text;
}

}  // namespace

void LinkPair::port_error(int side, const std::string& text) {
  char where[96];
  std::snprintf(where, sizeof(where), "%.3f us, %s core cycle %llu: ", double(now_) * 1e-6, side ? "B" : "A",
                (unsigned long long)core_cycles(side));
  std::printf("     port rule at %s%s\n", where, text.c_str());
  std::fflush(stdout);
  throw TestAbort(std::string("port rule at ") + where + text);
}

void LinkPair::port_rules_reset(int side) {
  int partner = 1 - side;

  // Registers return to their reset values
  irq_enable_[side] = 0;
  lane_disable_[side] = 0;
  disable_waits_active_[side] = 0;
  irq_stray_[side] = 0;
  apb_setup_in_reset_[side] = true;

  // Both ends start their credit afresh, and the partner restarts when it trains again
  for (int vc = 0; vc < kChannels; vc++) {
    credit_[side][vc] = CreditView();
    credit_[partner][vc] = CreditView();
  }
  credit_pending_[side].clear();
  credit_pending_[partner].clear();
  credit_fields_after_[side] = monitor[partner].trainings;
  credit_fields_after_[partner] = monitor[side].trainings;
  credit_suspended_[partner] = true;
  credit_restart_after_[partner] = monitor[partner].trainings;
}

// Core domain, before the edge: reset, APB handshake, interrupt, credit arrivals

void LinkPair::core_port_rules(int side) {
  LinkModel* model = model_[side].get();
  bool logic_reset = core_logic_in_reset(side);

  // Credit fields from the partner's wire that can have reached this side by now
  auto& pending = credit_pending_[side];
  while (!pending.empty() && pending.front().arrival <= now_) {
    const CreditField field = pending.front();
    pending.pop_front();
    CreditView& view = credit_[side][field.vc];
    if (!view.known) {
      view.known = true;
      view.limit = view.sent + ((4 * int64_t(field.credit) - view.sent) & 1023);
    } else {
      // A forged field can move back as delivered, and the bound then keeps its limit.
      // A step of exactly 128 units is a whole 512-slot buffer freed between two fields.
      int step = (field.credit - view.field) & 255;
      if (step <= 128) view.limit += 4 * step;
    }
    view.field = field.credit;
  }

  // APB: no wait state, except one after a reset that held the setup phase
  if (model->psel_i && !model->penable_i) {
    apb_setup_in_reset_[side] = logic_reset;
    apb_waits_[side] = 0;
  } else if (model->psel_i && model->penable_i && !logic_reset) {
    if (!model->pready_o) {
      int allowed = apb_setup_in_reset_[side] ? 1 : 0;
      if (++apb_waits_[side] > allowed)
        port_error(side, "pready_o low in access cycle " + std::to_string(apb_waits_[side]) + " of a transfer to " +
                             hex(model->paddr_i) + (allowed ? " set up in reset" : ""));
    } else {
      apb_transfer_rules(side);
    }
  }

  // The interrupt needs an enabled cause
  if (!logic_reset && model->irq_o && irq_enable_[side] == 0) {
    if (++irq_stray_[side] > kIrqLag) port_error(side, "irq_o high with IRQ_ENABLE zero");
  } else {
    irq_stray_[side] = 0;
  }
}

// One completed APB transfer: PSLVERR, read data and the registers we follow

void LinkPair::apb_transfer_rules(int side) {
  LinkModel* model = model_[side].get();
  uint16_t address = uint16_t(model->paddr_i);
  bool write = model->pwrite_i;
  uint32_t data = model->prdata_o;
  bool error = model->pslverr_o;
  RegisterRule rule = register_rule(address);
  std::string what = std::string(write ? "write to " : "read of ") + hex(address);
  apb_transfers_checked_++;

  bool error_expected = !rule.mapped || (write && !rule.writable);
  if (error != error_expected)
    port_error(side, what + (error ? " ended with PSLVERR" : " ended without PSLVERR"));

  if (write) {
    if (error) return;
    unsigned strobe = model->pstrb_i;
    uint32_t wdata = model->pwdata_i;
    if (address == CLL_REG_IRQ_ENABLE) irq_enable_[side] = merge(irq_enable_[side], wdata, strobe) & CLL_IRQ_ALL;
    if (address == CLL_REG_CONTROL) {
      unsigned lanes = (merge(lane_disable_[side] << CLL_CONTROL_LANE_DISABLE_SHIFT, wdata, strobe) &
                        CLL_CONTROL_LANE_DISABLE_MASK) >>
                       CLL_CONTROL_LANE_DISABLE_SHIFT;
      lanes &= kLaneMask;
      for (int lane = 0; lane < kLanes; lane++)
        if (((lanes & ~lane_disable_[side]) >> lane) & 1) disabled_at_[side][lane] = now_;
      if (!monitor[side].in_flits()) disable_waits_active_[side] |= lanes & ~lane_disable_[side];
      disable_waits_active_[side] &= lanes;
      lane_disable_[side] = lanes;
    }
    return;
  }

  if (error) {
    if (data != 0) port_error(side, what + " with PSLVERR returned " + hex(data) + ", not zero");
    return;
  }
  if (data & ~rule.read_mask) port_error(side, what + " returned " + hex(data) + ", bits set outside its fields");

  uint32_t expected = 0;
  bool known = false;
  switch (address) {
    case CLL_REG_ID:
      expected = CLL_ID_VALUE;
      known = true;
      break;
    case CLL_REG_PARAM:
      expected = uint32_t(kLanes) << CLL_PARAM_MAX_LANES_SHIFT | uint32_t(kChannels) << CLL_PARAM_NUM_VC_SHIFT;
      known = true;
      break;
    case CLL_REG_DEPTH:
      expected = uint32_t(kReplayDepth[side]) << CLL_DEPTH_REPLAY_SHIFT |
                 uint32_t(kReorderDepth[side]) << CLL_DEPTH_REORDER_SHIFT |
                 uint32_t(kRxVcSlots[side]) << CLL_DEPTH_RX_VC_SLOTS_SHIFT;
      known = true;
      break;
    case CLL_REG_STATUS:
      if (((data & CLL_STATUS_STATE_MASK) >> CLL_STATUS_STATE_SHIFT) > CLL_STATE_DOWN)
        port_error(side, what + " returned " + hex(data) + ", no such training state");
      break;
    case CLL_REG_LOG_STATUS:
      if (((data & CLL_LOG_STATUS_COUNT_MASK) >> CLL_LOG_STATUS_COUNT_SHIFT) > CLL_LOG_DEPTH)
        port_error(side, what + " returned " + hex(data) + ", more entries than the log holds");
      break;
    case CLL_REG_LOG_DATA: {
      uint32_t code = data & 0x1F, channel = (data >> 5) & 0x7;
      bool with_channel = code == 9 || code == 10;
      if (code > 13 || (code == 0 && data != 0) || (!with_channel && channel != 0) ||
          (with_channel && channel >= unsigned(kChannels)))
        port_error(side, what + " returned " + hex(data) + ", not an error log entry");
      break;
    }
    default:
      break;
  }
  if (known && data != expected) port_error(side, what + " returned " + hex(data) + ", expected " + hex(expected));
}

// Lane domain, before the edge: disabled lanes and the PHY reset handshake

void LinkPair::lane_port_rules(int side, unsigned valid_mask) {
  LinkModel* model = model_[side].get();
  bool quiet_reset = lane_logic_in_reset(side) || core_logic_in_reset(side);
  for (int lane = 0; lane < kLanes; lane++) {
    bool request = (model->phy_rst_req_o >> lane) & 1;

    // A lane disabled during training may keep sending training words until
    // the side next enters active, so its drain time counts from there.
    bool waits = (disable_waits_active_[side] >> lane) & 1;
    if (waits && monitor[side].in_flits()) {
      disable_waits_active_[side] &= ~(1u << lane);
      disabled_at_[side][lane] = now_;
      waits = false;
    }
    if (((lane_disable_[side] >> lane) & 1) && !waits && now_ - disabled_at_[side][lane] > kDisableDrain) {
      if ((valid_mask >> lane) & 1)
        port_error(side, "phy_tx_valid_o[" + std::to_string(lane) + "] high on a lane set in LANE_DISABLE");
      if (request) port_error(side, "phy_rst_req_o[" + std::to_string(lane) + "] high on a lane set in LANE_DISABLE");
    }

    int& held = request_after_ack_[side][lane];
    if (request && phy[side][lane].ack && !quiet_reset) {
      if (++held > kRequestDrop)
        port_error(side, "phy_rst_req_o[" + std::to_string(lane) + "] still high " + std::to_string(held) +
                             " lane cycles after phy_rst_ack_i");
    } else {
      held = 0;
    }
  }
}

// Lane domain, before the edge: the PHY reset handshake of Detect. A request
// must be raised with the acknowledge low, and only a core reset, a lane reset
// or a lane disable takes it down before its acknowledge. A lane that the side
// reports in rx_lane_mask must have completed a handshake in the detect before
// that training, so its request fell after the side went quiet and its
// acknowledge dropped before the first training word. A quiet spell of
// kQuietColumns lane cycles without a word marks the retrain or detect.

void LinkPair::phy_handshake_rules(int side, const LaneWord words[kLanes], unsigned valid_mask) {
  LinkModel* model = model_[side].get();
  const bool in_reset = core_reset_[side];
  const bool lane_quiet = lane_logic_in_reset(side);
  for (int lane = 0; lane < kLanes; lane++) {
    Handshake& hs = handshake_[side][lane];
    bool request = (model->phy_rst_req_o >> lane) & 1;
    bool ack = (model->phy_rst_ack_i >> lane) & 1;
    std::string name = "[" + std::to_string(lane) + "]";

    if (in_reset) {
      hs = Handshake();
      hs.request = request;
      hs.ack = ack;
      continue;
    }

    if (request && !hs.request) {
      if (ack)
        port_error(side, "phy_rst_req_o" + name + " raised while phy_rst_ack_i" + name +
                             " of the last request is still high");
      hs.acked = false;
      hs.awaiting_drop = false;
    }
    if (request && ack) hs.acked = true;

    // A lane reset can take the request down at the edge its acknowledge
    // rises, so an acknowledge high as the request falls still answers it.
    // No request is raised on a high acknowledge, which is checked above.
    if (!request && hs.request && ack) hs.acked = true;
    if (!request && hs.request && core_logic_in_reset(side)) {
      hs.acked = false;
    } else if (!request && hs.request) {
      bool disabled = (lane_disable_[side] >> lane) & 1;
      if (!hs.acked && !lane_quiet && !disabled)
        port_error(side, "phy_rst_req_o" + name + " withdrawn before phy_rst_ack_i" + name);
      if (hs.acked) {
        hs.awaiting_drop = true;
        hs.complete = false;
        hs.request_fell = now_;
      }
    }
    if (hs.awaiting_drop && !ack) {
      hs.awaiting_drop = false;
      hs.complete = true;
      hs.ack_fell = now_;
      handshakes_seen_++;
    }
    hs.request = request;
    hs.ack = ack;
  }

  // Training words at the transmit port
  if (core_logic_in_reset(side)) return;
  if (valid_mask == 0) {
    if (++quiet_columns_[side] == kQuietColumns) quiet_since_[side] = now_ - (kQuietColumns - 1) * kLanePeriod;
    return;
  }
  bool long_quiet = quiet_columns_[side] >= kQuietColumns;
  quiet_columns_[side] = 0;
  for (int lane = 0; lane < kLanes; lane++) {
    cll_ref::TsWord ts;
    if (!((valid_mask >> lane) & 1) || !cll_ref::ts_parse(words[lane].data(), &ts)) continue;
    if (long_quiet) {
      long_quiet = false;
      training_open_[side] = true;
      mask_checked_[side] = false;
      lanes_reset_[side] = 0;
      for (int l = 0; l < kLanes; l++) {
        const Handshake& hs = handshake_[side][l];
        if (hs.complete && hs.request_fell >= quiet_since_[side]) lanes_reset_[side] |= 1u << l;
      }
    }
    if (!training_open_[side] || mask_checked_[side] || ts.type != cll_ref::kTsConfig) continue;
    mask_checked_[side] = true;
    masks_judged_++;
    unsigned without = ts.rx_lane_mask & ~lanes_reset_[side];
    if (without)
      port_error(side, "TS_CONFIG reports rx_lane_mask " + hex(ts.rx_lane_mask) + ", but lanes " + hex(without) +
                           " had no PHY reset handshake of their own in the detect before this training");
  }
}

// Credit: a partner's field counts from the time its flit can first reach this side

void LinkPair::credit_field(const FlitInfo& info) {
  int sender = info.side, receiver = 1 - sender;

  // The sender's first flit after its restart for a fresh partner
  if (credit_suspended_[sender] && monitor[sender].trainings > credit_restart_after_[sender]) {
    credit_suspended_[sender] = false;
    for (int vc = 0; vc < kChannels; vc++) {
      credit_[sender][vc].sent = 0;
      credit_[sender][vc].exempt = source[sender][vc].mid_message();
    }
  }

  if (monitor[sender].trainings <= credit_fields_after_[receiver]) return;

  // Cumulative on the wire
  if (info.lcw.credit_vc < kChannels) {
    CreditView& view = credit_[receiver][info.lcw.credit_vc];
    if (view.wire_known && ((info.lcw.credit - view.wire_field) & 255) > 128)
      port_error(sender, "credit field of ch" + std::to_string(info.lcw.credit_vc) + " moved back from " +
                             std::to_string(view.wire_field) + " to " + std::to_string(info.lcw.credit));
    view.wire_known = true;
    view.wire_field = uint8_t(info.lcw.credit);
  }

  // As the partner will get it
  cll_ref::Lcw lcw = info.lcw;
  if (forged_ && forged_side_ == sender && forged_column_ == info.first_column) lcw = forged_lcw_;
  forged_ = false;
  if (lcw.credit_vc >= kChannels) return;
  uint64_t delay = *std::min_element(channel[sender].delay, channel[sender].delay + kLanes);
  credit_pending_[receiver].push_back({info.time + delay, int(lcw.credit_vc), uint8_t(lcw.credit)});
}

void LinkPair::lcw_forged(const FlitInfo& info, const cll_ref::Lcw& lcw) {
  forged_ = true;
  forged_side_ = info.side;
  forged_column_ = info.first_column;
  forged_lcw_ = lcw;
}

void LinkPair::credit_taken(int side, int vc, int slots) {
  CreditView& view = credit_[side][vc];
  if (credit_suspended_[side]) return;
  if (view.exempt) {
    if (source[side][vc].last()) view.exempt = false;
    return;
  }
  if (slots == 0) return;
  view.sent += slots;
  std::string where = "s_axis ch" + std::to_string(vc) + ": word with " + std::to_string(slots) + " kept slots ";
  if (!view.known) port_error(side, where + "accepted before any credit field for the channel");
  credit_words_checked_++;
  least_credit_left_ = std::min(least_credit_left_, view.limit - view.sent);
  if (view.sent > view.limit)
    port_error(side, where + "accepted beyond credit, " + std::to_string(view.sent) + " slots taken against " +
                         std::to_string(view.limit) + " offered");
}

}  // namespace tb

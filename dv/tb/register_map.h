// Register offsets the link tests use, taken from the software header

#pragma once

#include <cstdint>

#if __has_include("cll_regs.h")
#include "cll_regs.h"
#define TB_REGS_KNOWN 1
#else
#define TB_REGS_KNOWN 0
#endif

namespace tb {
namespace regs {

#if TB_REGS_KNOWN
constexpr bool kKnown = true;
constexpr uint16_t kIdAddress = CLL_REG_ID;
constexpr uint32_t kIdValue = CLL_ID_VALUE;
constexpr uint16_t kUnmappedAddress = 0xFFC;
constexpr uint16_t kStrobeAddress = CLL_REG_REPLAY_TIMEOUT;
constexpr uint32_t kStrobeFlip = 0x00000101;  // byte 1 must not change
constexpr uint16_t counter(unsigned index) { return uint16_t(CLL_REG_COUNTER(index)); }
constexpr unsigned kRxCorrectedSymbols = CLL_CNT_RX_CORRECTED_SYMBOLS;
constexpr unsigned kRxUncorrectable = CLL_CNT_RX_UNCORRECTABLE;
constexpr unsigned kRxCrcFailures = CLL_CNT_RX_CRC_FAILURES;
constexpr unsigned kRxTruncated = CLL_CNT_RX_TRUNCATED;
constexpr unsigned kRxReorderOverflows = CLL_CNT_RX_REORDER_OVERFLOWS;
constexpr unsigned kTxReplayTimeouts = CLL_CNT_TX_REPLAY_TIMEOUTS;
constexpr unsigned kPartnerFresh = CLL_CNT_LT_PARTNER_FRESH;
constexpr unsigned kDegrades = CLL_CNT_LT_DEGRADES;
constexpr unsigned kTxGbnReceived = CLL_CNT_TX_GBN_RECEIVED;
constexpr unsigned kTxReplayLimit = CLL_CNT_TX_REPLAY_LIMIT;
constexpr unsigned kRetrains = CLL_CNT_LT_RETRAINS;
#else
// Without the header every register check fails, so these are never trusted
constexpr bool kKnown = false;
constexpr uint16_t kIdAddress = 0;
constexpr uint32_t kIdValue = 0;
constexpr uint16_t kUnmappedAddress = 0;
constexpr uint16_t kStrobeAddress = 0;
constexpr uint32_t kStrobeFlip = 0;
constexpr uint16_t counter(unsigned) { return 0; }
constexpr unsigned kRxCorrectedSymbols = 0, kRxUncorrectable = 0, kRxCrcFailures = 0, kRxTruncated = 0,
                   kRxReorderOverflows = 0, kTxReplayTimeouts = 0, kPartnerFresh = 0, kDegrades = 0,
                   kTxGbnReceived = 0, kTxReplayLimit = 0, kRetrains = 0;
#endif

}  // namespace regs
}  // namespace tb

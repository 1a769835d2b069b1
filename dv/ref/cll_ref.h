// Caddis-LL transaction-level reference model

#pragma once

#include <cstddef>
#include <cstdint>
#include <deque>
#include <map>
#include <set>
#include <string>
#include <vector>

namespace cll_ref {

constexpr int kFlitBytes = 256, kSlots = 14, kSlotBytes = 16, kLcwByte = 224, kCrcByte = 232,
              kParityByte = 240;
constexpr int kPayloadBytes = kSlots * kSlotBytes;
constexpr int kSegments = 8, kLaneBytes = 32;
constexpr int kCodewords = 4, kRsSymbols = 64, kRsData = 60, kRsParity = 4;
constexpr int kSeqSpace = 1024, kSeqHalf = 512;
constexpr uint64_t kTsSync = 0x1E78E1875A3CC3A5ull;
enum TsType : uint8_t { kTsLock = 1, kTsConfig = 2, kTsStart = 3 };
enum TsFlag : uint8_t { kTsFresh = 1, kTsFreshAck = 2, kTsRxReady = 4 };

// Sequence arithmetic modulo 1024
inline uint16_t seq_add(uint16_t a, int b) { return uint16_t((a + b) & (kSeqSpace - 1)); }
inline int seq_diff(uint16_t a, uint16_t b) { return (a - b) & (kSeqSpace - 1); }  // a - b, 0..1023

// CRC-64/WE over bytes MSB first, and the flit CRC at bytes 232..239 (big-endian)
uint64_t crc64_we(const uint8_t* data, size_t n);
void crc64_fill(uint8_t flit[256]);
bool crc64_check(const uint8_t flit[256]);

// CRC-32 as zlib computes it
uint32_t crc32_zlib(const uint8_t* data, size_t n);

// GF(2^8), polynomial 0x11D
uint8_t gf_mul(uint8_t a, uint8_t b);
uint8_t gf_inv(uint8_t a);
uint8_t gf_exp(int power);  // alpha^power, any integer power

// One RS(64,60) codeword, symbol 0 is the highest-degree coefficient
void rs_encode_codeword(uint8_t symbols[64]);  // fills 60..63 from 0..59
struct RsResult {
  bool uncorrectable;
  int corrected_symbols;
};
RsResult rs_decode_codeword(uint8_t symbols[64]);  // corrects in place unless uncorrectable

// Four interleaved codewords of a flit: codeword c symbol j is byte 4j+c
void rs_encode(uint8_t flit[256]);  // bytes 240..255
// Corrects every correctable codeword in place; uncorrectable if any codeword is
RsResult rs_decode(uint8_t flit[256]);
void rs_syndromes(const uint8_t flit[256], uint8_t syndromes[4][4]);

// Link control word at bytes 224..231, little-endian
struct Lcw {
  bool is_data;
  uint16_t seq, ack, nak_seq;
  bool nak_gbn;
  uint8_t credit_vc, credit, slot_vc, slot_count;
  uint16_t slot_last;
};
uint64_t lcw_pack(const Lcw& lcw);
Lcw lcw_unpack(uint64_t value);
Lcw lcw_get(const uint8_t flit[256]);
void lcw_put(uint8_t flit[256], const Lcw& lcw);
bool operator==(const Lcw& a, const Lcw& b);

// Payload (slots * 16 bytes, the rest zero), LCW, CRC and parity
void flit_build(uint8_t flit[256], const Lcw& lcw, const uint8_t* payload, int slots);

// Training word, one 32-byte lane word
struct TsWord {
  uint8_t type, lane;
  uint16_t index;
  uint8_t rx_lane_mask, max_lanes, num_vc, replay_log2, reorder_log2, flags;
  uint16_t expected_seq;
  uint8_t width;
};
void ts_build(const TsWord& ts, uint8_t word[32]);
bool ts_parse(const uint8_t word[32], TsWord* ts);  // true when sync and check code are good

// Striping: segment s travels on logical lane s % width as that lane's word s / width
inline int seg_lane(int segment, int width) { return segment % width; }
inline int seg_word(int segment, int width) { return segment / width; }
inline int lane_segment(int lane, int word, int width) { return word * width + lane; }
void stripe(const uint8_t flit[256], int width, uint8_t words[8][32]);  // words[s] = segment s
// Flit byte carried at position pos (0 .. 256/width - 1) of a lane's bytes for one flit
int lane_stream_byte(int width, int lane, int pos);

// Packing: slots of one channel per flit, slots 0..count-1, messages span flits
struct PackedFlit {
  uint8_t vc = 0, slot_count = 0;
  uint16_t slot_last = 0;
  uint8_t payload[kPayloadBytes] = {};
};

class Packer {
 public:
  explicit Packer(int num_vc);
  // A message of 16..256 bytes, padded with zeros to whole slots
  void push(int vc, const std::vector<uint8_t>& message);
  int pending_slots(int vc) const;
  // Up to max_slots of this channel's pending slots
  bool next_flit(int vc, PackedFlit* flit, int max_slots = kSlots);
  // Round robin over channels with pending slots, full flits where the backlog allows
  bool next_flit_rr(PackedFlit* flit);

 private:
  struct Slot {
    uint8_t bytes[kSlotBytes];
    bool last;
  };
  std::vector<std::deque<Slot>> queues_;
  int next_vc_ = 0;
};

// Rebuilds messages from data flits delivered once each in sequence order and
// compares them with the messages expected per channel.
class PackChecker {
 public:
  explicit PackChecker(int num_vc);
  void expect(int vc, const std::vector<uint8_t>& message);
  // Checks the slot map and unused bytes, then each completed message
  bool accept(const uint8_t flit[256], std::string* error);
  int messages_matched() const { return matched_; }
  int messages_outstanding() const;
  // Slot fill of the data flits accepted so far, in percent
  double fill_percent() const;

 private:
  int num_vc_;
  std::vector<std::deque<std::vector<uint8_t>>> expected_;
  std::vector<std::vector<uint8_t>> partial_;
  int matched_ = 0;
  uint64_t data_flits_ = 0, slots_ = 0;
};

// Sender side of the replay protocol. Time is in the caller's units (core cycles).
struct TxFlit {
  bool is_data;
  bool replay;
  uint16_t seq;
  uint64_t id;  // caller's handle of the payload, for data flits
};

class Sender {
 public:
  Sender(int replay_depth, uint64_t replay_timeout, int replay_limit);
  bool window_full() const;
  // Next flit: a replay, else a new flit when have_new and the window has room, else idle
  TxFlit next(bool have_new, uint64_t new_id, uint64_t now);
  // Fields of a good received flit. False for a transmit protocol error: an ack
  // or a go-back-N NAK naming a number not yet sent.
  bool feedback(uint16_t ack, uint16_t nak_seq, bool nak_gbn, uint64_t now);
  // Entering active: go-back-N from resume_seq, free everything below it.
  // False when resume_seq is neither unacknowledged nor the next seq.
  bool resume(uint16_t resume_seq, uint64_t now);
  void restart();  // partner fresh: drop the window, restart at seq 0
  uint16_t next_seq() const { return next_; }
  uint16_t oldest() const { return oldest_; }  // oldest unacknowledged
  int outstanding() const { return seq_diff(next_, oldest_); }
  bool retrain_requested() const { return retrain_; }
  uint64_t timeouts() const { return timeouts_; }

 private:
  void queue_resend(uint16_t from, uint16_t to_exclusive);
  int depth_;
  uint64_t timeout_;
  int limit_;
  uint16_t next_ = 0, oldest_ = 0;
  std::map<uint16_t, uint64_t> stored_;  // seq to id
  std::deque<uint16_t> resend_;
  std::set<uint16_t> resume_pass_;  // queued by the last resume or during its pass, never counted
  uint64_t timer_start_ = 0;
  int oldest_replays_ = 0;
  bool retrain_ = false;
  uint64_t timeouts_ = 0;
};

// Receiver side: duplicate discard, NAK generation, reorder and in-order release
struct Nak {
  uint16_t seq;
  bool gbn;
};

class Receiver {
 public:
  Receiver(int reorder_depth, uint64_t renak_interval);
  // A good flit; data flits released in order are appended to released, and
  // the numbers it queued NAKs for to queued. Release is immediate here, so R
  // always equals E.
  void accept(bool is_data, uint16_t seq, uint64_t now, std::vector<uint16_t>* released,
              std::vector<Nak>* queued = nullptr);
  // A flit that failed while the link is active and holds no training word:
  // NAK the front F, the lowest number neither stored nor NAKed
  void failed(uint64_t now, std::vector<Nak>* queued = nullptr);
  void resume();  // entering active, F back to S
  // NAK for the next outgoing flit, if any (one per flit, oldest first)
  bool pop_nak(uint64_t now, Nak* nak);
  uint16_t expected() const { return expected_; }
  uint16_t nak_front() const;
  uint16_t sent_bound() const { return sent_bound_; }
  uint16_t ack() const { return seq_add(expected_, -1); }
  void restart();
  uint64_t duplicates() const { return duplicates_; }
  uint64_t overflows() const { return overflows_; }

 private:
  void nak_missing_below(uint16_t seq, uint64_t now);
  void classify(bool is_data, uint16_t seq, uint64_t now, std::vector<uint16_t>* released);
  void raise_sent_bound(uint16_t bound);
  void pull_back_front();
  int depth_;
  uint64_t renak_;
  uint16_t expected_ = 0;
  uint16_t sent_bound_ = 0;  // S, one past the highest number shown sent
  std::map<uint16_t, bool> stored_;
  std::map<uint16_t, uint64_t> naked_;  // seq to time it was last queued for a NAK
  std::deque<Nak> naks_;
  bool gbn_pending_ = false;
  uint64_t duplicates_ = 0, overflows_ = 0;
};

// Observes one direction of the wire at the sender and checks it obeys the
// protocol: a data flit is the next new seq or a resend, within the sender's
// window, of a stored flit with identical payload and slot map; an idle flit
// carries the next new seq; the ack field is cumulative and never moves back.
class WireChecker {
 public:
  explicit WireChecker(int replay_depth);
  bool on_flit(const uint8_t flit[256], std::string* error);
  // The partner's ack field as seen on its own wire, refers to this direction's seqs
  bool on_partner_ack(uint16_t ack, std::string* error);
  // The partner's NAK fields, checked against the partner's REORDER_DEPTH and
  // against this side's next number. A selective NAK may name a number not yet
  // sent only as far as the flits of this direction that failed since the
  // partner last took a good idle flit allow (failed_since_idle).
  bool on_partner_nak(uint16_t ack, uint16_t nak_seq, bool nak_gbn, int reorder_depth, uint64_t failed_since_idle,
                      std::string* error);
  void restart();  // fresh restart of either side
  uint64_t new_flits() const { return new_; }
  uint64_t resent_flits() const { return resent_; }
  uint64_t idle_flits() const { return idle_; }

 private:
  int depth_;
  uint16_t next_ = 0;
  bool ack_seen_ = false;
  uint16_t last_ack_ = 0;  // ack this side sent
  bool partner_ack_seen_ = false;
  uint16_t partner_ack_ = 0;
  std::map<uint16_t, std::vector<uint8_t>> sent_;  // seq to payload and slot map
  uint64_t new_ = 0, resent_ = 0, idle_ = 0;
};

}  // namespace cll_ref

// Reference model checks: RS and CRC vectors for check_rs.py, packing and replay models

#include <cinttypes>
#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <deque>
#include <map>
#include <random>
#include <string>
#include <vector>

#include "cll_ref.h"

using namespace cll_ref;

namespace {

int passed = 0;
int failed = 0;

void check(bool ok, const std::string& name, const std::string& detail = "") {
  if (ok) {
    passed++;
  } else {
    failed++;
    std::printf("FAIL %s %s\n", name.c_str(), detail.c_str());
  }
}

std::string hex(const uint8_t* data, size_t n) {
  std::string text;
  char pair[3];
  for (size_t i = 0; i < n; i++) {
    std::snprintf(pair, sizeof(pair), "%02x", data[i]);
    text += pair;
  }
  return text;
}

// Vectors for check_rs.py

void write_vectors(const char* path, uint64_t seed) {
  std::mt19937_64 rng(seed);
  FILE* file = std::fopen(path, "w");
  if (!file) {
    check(false, "vector_file", path);
    return;
  }
  std::fprintf(file, "seed %" PRIu64 "\n", seed);

  for (int n = 0; n < 200; n++) {
    std::vector<uint8_t> data(rng() % 300);
    for (auto& byte : data) byte = uint8_t(rng());
    std::fprintf(file, "crc64 %s %016" PRIx64 "\n", data.empty() ? "-" : hex(data.data(), data.size()).c_str(),
                 crc64_we(data.data(), data.size()));
    std::fprintf(file, "crc32 %s %08" PRIx32 "\n", data.empty() ? "-" : hex(data.data(), data.size()).c_str(),
                 crc32_zlib(data.data(), data.size()));
  }

  // Error weights 0..5, mostly in the correctable range
  static const int weights[] = {0, 1, 1, 2, 2, 2, 3, 4, 5};
  for (int n = 0; n < 3000; n++) {
    uint8_t codeword[64];
    for (int j = 0; j < kRsData; j++) codeword[j] = uint8_t(rng());
    rs_encode_codeword(codeword);
    std::fprintf(file, "encode %s %s\n", hex(codeword, kRsData).c_str(), hex(codeword, 64).c_str());

    int weight = weights[rng() % (sizeof(weights) / sizeof(weights[0]))];
    uint8_t received[64];
    std::memcpy(received, codeword, sizeof(received));
    std::vector<int> positions;
    while (int(positions.size()) < weight) {
      int position = int(rng() % 64);
      bool taken = false;
      for (int p : positions) taken = taken || p == position;
      if (taken) continue;
      positions.push_back(position);
      received[position] ^= uint8_t(1 + rng() % 255);
    }
    uint8_t decoded[64];
    std::memcpy(decoded, received, sizeof(decoded));
    RsResult result = rs_decode_codeword(decoded);
    std::fprintf(file, "decode %s %s %s %d\n", hex(received, 64).c_str(),
                 result.uncorrectable ? "uncorrectable" : "ok",
                 result.uncorrectable ? "-" : hex(decoded, 64).c_str(), result.corrected_symbols);
    if (weight <= 2)
      check(!result.uncorrectable && std::memcmp(decoded, codeword, 64) == 0 &&
                result.corrected_symbols == weight,
            "rs_decode_weight_" + std::to_string(weight));
  }
  std::fclose(file);
}

// Flit coding

void check_flit_coding(std::mt19937_64& rng) {
  const uint8_t text[] = "123456789";
  check(crc64_we(text, 9) == 0x62EC59E3F1A4F00Aull, "crc64_check_value");
  check(crc32_zlib(text, 9) == 0xCBF43926u, "crc32_check_value");

  // Worked example of the interface specification, Reed-Solomon code section
  {
    static const uint8_t tail[24] = {0xd9, 0xe4, 0x8a, 0x7c, 0x39, 0xe3, 0xfc, 0x3a, 0x38, 0xfc, 0x53, 0x8b,
                                     0x46, 0xf8, 0x3a, 0x61, 0x59, 0x52, 0xd6, 0x7e, 0xc3, 0x55, 0xcd, 0xd6};
    uint8_t flit[256] = {};
    for (int i = 0; i < kCrcByte; i++) flit[i] = uint8_t(i);
    crc64_fill(flit);
    rs_encode(flit);
    check(std::memcmp(flit + kCrcByte, tail, sizeof(tail)) == 0, "spec_example_crc_parity",
          hex(flit + kCrcByte, 24));
  }

  for (int n = 0; n < 200; n++) {
    Lcw lcw = {bool(rng() & 1),         uint16_t(rng() & 0x3FF), uint16_t(rng() & 0x3FF),
               uint16_t(rng() & 0x3FF), bool(rng() & 1),         uint8_t(rng() & 7),
               uint8_t(rng()),          uint8_t(rng() & 7),      uint8_t(rng() % 15),
               uint16_t(rng() & 0x3FFF)};
    uint8_t flit[256];
    uint8_t payload[kPayloadBytes];
    for (auto& byte : payload) byte = uint8_t(rng());
    flit_build(flit, lcw, payload, lcw.slot_count);
    check(lcw_get(flit) == lcw && crc64_check(flit), "lcw_round_trip");
    uint8_t clean[256];
    std::memcpy(clean, flit, sizeof(clean));
    RsResult none = rs_decode(flit);
    check(!none.uncorrectable && none.corrected_symbols == 0, "rs_clean_flit");

    // An 8-byte burst on one lane at every width stays within two symbols per codeword
    for (int width : {1, 2, 4, 8}) {
      int lane = int(rng() % unsigned(width));
      int lane_bytes = kFlitBytes / width;
      int start = int(rng() % unsigned(lane_bytes - 7));
      std::memcpy(flit, clean, sizeof(clean));
      for (int k = 0; k < 8; k++) flit[lane_stream_byte(width, lane, start + k)] ^= uint8_t(1 + rng() % 255);
      RsResult burst = rs_decode(flit);
      check(!burst.uncorrectable && burst.corrected_symbols == 8 && std::memcmp(flit, clean, 256) == 0,
            "burst_width_" + std::to_string(width));
    }
  }

  for (int n = 0; n < 50; n++) {
    TsWord ts = {uint8_t(1 + rng() % 3), uint8_t(rng() % 8), uint16_t(rng()), uint8_t(rng()), 4, 4, 7, 7,
                 uint8_t(rng() & 7),     uint16_t(rng() & 0x3FF), 4};
    uint8_t word[32];
    ts_build(ts, word);
    TsWord back = {};
    check(ts_parse(word, &back) && back.index == ts.index && back.expected_seq == ts.expected_seq &&
              back.flags == ts.flags,
          "ts_round_trip");
    word[rng() % 32] ^= uint8_t(1 + rng() % 255);
    check(!ts_parse(word, nullptr), "ts_corrupt_rejected");
  }
}

// Packing model against its own checker

void check_packing(std::mt19937_64& rng) {
  Packer packer(4);
  PackChecker checker(4);
  for (int n = 0; n < 2000; n++) {
    int vc = int(rng() % 4);
    std::vector<uint8_t> message(16 + rng() % 241);
    for (auto& byte : message) byte = uint8_t(rng());
    packer.push(vc, message);
    checker.expect(vc, message);
  }
  PackedFlit packed;
  std::string error;
  bool ok = true;
  while (ok && packer.next_flit_rr(&packed)) {
    Lcw lcw = {true, 0, 1023, 1023, false, 0, 0, packed.vc, packed.slot_count, packed.slot_last};
    uint8_t flit[256];
    flit_build(flit, lcw, packed.payload, packed.slot_count);
    ok = checker.accept(flit, &error);
  }
  check(ok && checker.messages_outstanding() == 0 && checker.messages_matched() == 2000, "pack_round_trip",
        error);
  std::printf("model packing fill under backlog: %.2f%%\n", checker.fill_percent());

  // A dropped or moved end bit must be caught
  for (int variant = 0; variant < 2; variant++) {
    Packer single(1);
    PackChecker strict(1);
    std::vector<uint8_t> message(64, 0x5A);
    single.push(0, message);
    strict.expect(0, message);
    single.next_flit(0, &packed);
    uint16_t ends = variant == 0 ? 0 : uint16_t(packed.slot_last >> 1);
    Lcw lcw = {true, 0, 1023, 1023, false, 0, 0, 0, packed.slot_count, ends};
    uint8_t flit[256];
    flit_build(flit, lcw, packed.payload, packed.slot_count);
    bool accepted = strict.accept(flit, &error);
    if (variant == 0)
      check(accepted && strict.messages_outstanding() == 1, "pack_missing_end_seen");
    else
      check(!accepted, "pack_early_end_caught");
  }
}

// Replay model: two sides over a lossy delayed channel, each message exactly once in order

struct Side {
  Sender sender;
  Receiver receiver;
  WireChecker wire;
  uint64_t next_id = 0;
  uint64_t delivered = 0;
  std::map<uint16_t, uint64_t> held = {};  // seq to id of flits received, not yet released
  uint64_t failed = 0, failed_at_idle = 0;  // flits arriving here that failed, and that count at the last good idle
  uint64_t protocol_errors = 0;
};

struct InFlight {
  uint64_t arrive;
  bool good;
  Lcw lcw;
  uint64_t id;
};

// min_share: the least fraction of steps that must deliver, a progress check only
void check_replay(std::mt19937_64& rng, double loss, int reorder_depth, uint64_t steps, double min_share) {
  const uint64_t delay = 25;
  Side sides[2] = {{Sender(128, 400, 8), Receiver(reorder_depth, 150), WireChecker(128)},
                   {Sender(128, 400, 8), Receiver(reorder_depth, 150), WireChecker(128)}};
  std::deque<InFlight> channel[2];
  std::uniform_real_distribution<double> uniform(0.0, 1.0);
  bool ok = true;
  std::string error;

  for (uint64_t now = 0; now < steps && ok; now++) {
    for (int d = 0; d < 2 && ok; d++) {
      Side& tx = sides[d];
      Side& rx = sides[1 - d];
      TxFlit out = tx.sender.next(true, tx.next_id, now);
      if (out.is_data && !out.replay) tx.next_id++;

      Lcw lcw = {out.is_data, out.seq, tx.receiver.ack(), tx.receiver.ack(), false, 0, 0, 0, 0, 0};
      Nak nak;
      if (tx.receiver.pop_nak(now, &nak)) {
        lcw.nak_seq = nak.seq;
        lcw.nak_gbn = nak.gbn;
      }
      uint8_t payload[kPayloadBytes] = {};
      if (out.is_data) {
        lcw.slot_count = 1;
        std::memcpy(payload, &out.id, sizeof(out.id));
      }
      uint8_t flit[256];
      flit_build(flit, lcw, payload, lcw.slot_count);
      if (!tx.wire.on_flit(flit, &error) || !rx.wire.on_partner_ack(lcw.ack, &error) ||
          !rx.wire.on_partner_nak(lcw.ack, lcw.nak_seq, lcw.nak_gbn, reorder_depth, tx.failed - tx.failed_at_idle,
                                  &error)) {
        ok = false;
        break;
      }
      channel[d].push_back({now + delay, uniform(rng) >= loss, lcw, out.id});

      while (!channel[d].empty() && channel[d].front().arrive <= now) {
        InFlight in = channel[d].front();
        channel[d].pop_front();
        if (!in.good) {
          rx.failed++;
          rx.receiver.failed(now);
          continue;
        }
        if (!in.lcw.is_data) rx.failed_at_idle = rx.failed;
        std::vector<uint16_t> released;
        rx.receiver.accept(in.lcw.is_data, in.lcw.seq, now, &released);
        if (in.lcw.is_data) rx.held[in.lcw.seq] = in.id;
        for (uint16_t seq : released) {
          auto held = rx.held.find(seq);
          if (held == rx.held.end() || held->second != rx.delivered) {
            ok = false;
            error = "released seq " + std::to_string(seq) + " out of order or unknown";
            break;
          }
          rx.held.erase(held);
          rx.delivered++;
        }
        if (!rx.sender.feedback(in.lcw.ack, in.lcw.nak_seq, in.lcw.nak_gbn, now)) rx.protocol_errors++;
      }
    }
  }
  for (int d = 0; d < 2; d++) {
    // Delivered count can lag sent by the flits in flight and the window, never exceed it
    bool order_ok = sides[1 - d].delivered <= sides[d].next_id &&
                    sides[d].next_id - sides[1 - d].delivered <= 128 + 2 * delay;
    ok = ok && order_ok && double(sides[1 - d].delivered) > min_share * double(steps);
    if (sides[d].protocol_errors) {
      ok = false;
      error = std::to_string(sides[d].protocol_errors) + " feedback fields counted as transmit protocol errors";
    }
    if (!order_ok || double(sides[1 - d].delivered) <= min_share * double(steps)) error = "too little delivered";
  }
  char label[96];
  std::snprintf(label, sizeof(label), "replay_loss_%.3f_depth_%d", loss, reorder_depth);
  check(ok, label, error);
  std::printf("%s: delivered %" PRIu64 " and %" PRIu64 " of %" PRIu64 " steps, timeouts %" PRIu64 "\n",
              label, sides[1].delivered, sides[0].delivered, steps,
              sides[0].sender.timeouts() + sides[1].sender.timeouts());
}

// Replay limit 0: the NAK resend of the oldest flit asks for retrain, and the
// go-back-N of the resume resends the window without asking again. A NAK of
// the oldest flit during that pass is not counted either, and one after it is.
void check_limit_zero() {
  Sender sender(32, 100000, 0);
  uint64_t now = 0;
  for (int i = 0; i < 8; i++) sender.next(true, uint64_t(i), now++);
  sender.feedback(1, 2, false, now++);
  TxFlit resend = sender.next(false, 0, now++);
  bool first = resend.replay && resend.seq == 2 && sender.retrain_requested();
  bool valid = sender.resume(2, now++);
  bool pass = valid && !sender.retrain_requested();
  const uint16_t order[] = {2, 3, 4, 5, 6, 7, 2};
  for (uint16_t seq : order) {
    TxFlit flit = sender.next(false, 0, now++);
    pass = pass && flit.replay && flit.seq == seq && !sender.retrain_requested();
    if (seq == 3) sender.feedback(1, 2, false, now++);
  }
  sender.feedback(1, 2, false, now++);
  resend = sender.next(false, 0, now++);
  bool again = resend.replay && resend.seq == 2 && sender.retrain_requested();
  check(first && pass && again, "replay_limit_zero_resume",
        std::string(first ? "" : "first resend not counted; ") + (pass ? "" : "resume pass counted; ") +
            (again ? "" : "NAK resend after the pass not counted"));
}

}  // namespace

int main(int argc, char** argv) {
  if (argc < 3) {
    std::printf("usage: ref_test VECTOR_FILE CHECK_SCRIPT [SEED]\n0 passed, 1 failed\n");
    return 1;
  }
  uint64_t seed = argc > 3 ? std::strtoull(argv[3], nullptr, 0) : std::random_device{}();
  std::printf("seed %" PRIu64 "\n", seed);
  std::mt19937_64 rng(seed);

  write_vectors(argv[1], seed);
  check_flit_coding(rng);
  check_packing(rng);
  check_replay(rng, 0.0, 128, 20000, 0.99);
  check_replay(rng, 0.01, 128, 20000, 0.9);
  check_replay(rng, 0.05, 128, 20000, 0.4);
  check_replay(rng, 0.02, 32, 20000, 0.3);
  check_replay(rng, 0.25, 128, 20000, 0.1);
  check_limit_zero();

  std::string command = std::string("python3 ") + argv[2] + " " + argv[1];
  std::fflush(stdout);
  int status = std::system(command.c_str());
  check(status == 0, "check_rs.py", "exit status " + std::to_string(status));

  std::printf("%d passed, %d failed\n", passed, failed);
  return failed ? 1 : 0;
}

// Flit coding: CRC, Reed-Solomon, link control word, training word, striping

#include <cstring>

#include "cll_ref.h"

namespace cll_ref {

namespace {

constexpr uint64_t kCrc64Poly = 0x42F0E1EBA9EA3693ull;
constexpr uint16_t kGfPoly = 0x11D;

struct GfTables {
  uint8_t exp[512];
  uint8_t log[256];
  GfTables() {
    int value = 1;
    for (int i = 0; i < 255; i++) {
      exp[i] = uint8_t(value);
      log[value] = uint8_t(i);
      value <<= 1;
      if (value & 0x100) value ^= kGfPoly;
    }
    for (int i = 255; i < 512; i++) exp[i] = exp[i - 255];
    log[0] = 0;
  }
};

const GfTables& gf() {
  static const GfTables tables;
  return tables;
}

// g(x) = (x - a^0)(x - a^1)(x - a^2)(x - a^3), highest degree first
struct Generator {
  uint8_t coef[5];
  Generator() {
    uint8_t poly[5] = {1, 0, 0, 0, 0};
    int degree = 0;
    for (int root = 0; root < 4; root++) {
      uint8_t next[5] = {};
      uint8_t alpha = gf_exp(root);
      for (int i = 0; i <= degree; i++) {
        next[i] ^= poly[i];
        next[i + 1] ^= gf_mul(poly[i], alpha);
      }
      degree++;
      std::memcpy(poly, next, sizeof(poly));
    }
    std::memcpy(coef, poly, sizeof(coef));
  }
};

const Generator& generator() {
  static const Generator g;
  return g;
}

uint8_t poly_eval(const uint8_t* symbols, int count, uint8_t x) {
  uint8_t acc = 0;
  for (int j = 0; j < count; j++) acc = uint8_t(gf_mul(acc, x) ^ symbols[j]);
  return acc;
}

}  // namespace

uint8_t gf_mul(uint8_t a, uint8_t b) {
  if (a == 0 || b == 0) return 0;
  return gf().exp[gf().log[a] + gf().log[b]];
}

uint8_t gf_inv(uint8_t a) { return a == 0 ? 0 : gf().exp[255 - gf().log[a]]; }

uint8_t gf_exp(int power) { return gf().exp[((power % 255) + 255) % 255]; }

uint64_t crc64_we(const uint8_t* data, size_t n) {
  uint64_t crc = ~0ull;
  for (size_t i = 0; i < n; i++) {
    crc ^= uint64_t(data[i]) << 56;
    for (int bit = 0; bit < 8; bit++) crc = (crc & (1ull << 63)) ? (crc << 1) ^ kCrc64Poly : crc << 1;
  }
  return ~crc;
}

void crc64_fill(uint8_t flit[256]) {
  uint64_t crc = crc64_we(flit, kCrcByte);
  for (int i = 0; i < 8; i++) flit[kCrcByte + i] = uint8_t(crc >> (56 - 8 * i));
}

bool crc64_check(const uint8_t flit[256]) {
  uint64_t crc = crc64_we(flit, kCrcByte);
  for (int i = 0; i < 8; i++)
    if (flit[kCrcByte + i] != uint8_t(crc >> (56 - 8 * i))) return false;
  return true;
}

uint32_t crc32_zlib(const uint8_t* data, size_t n) {
  uint32_t crc = ~0u;
  for (size_t i = 0; i < n; i++) {
    crc ^= data[i];
    for (int bit = 0; bit < 8; bit++) crc = (crc & 1) ? (crc >> 1) ^ 0xEDB88320u : crc >> 1;
  }
  return ~crc;
}

void rs_encode_codeword(uint8_t symbols[64]) {
  const uint8_t* g = generator().coef;
  uint8_t remainder[4] = {};
  for (int j = 0; j < kRsData; j++) {
    uint8_t feedback = symbols[j] ^ remainder[0];
    for (int k = 0; k < 3; k++) remainder[k] = remainder[k + 1] ^ gf_mul(feedback, g[k + 1]);
    remainder[3] = gf_mul(feedback, g[4]);
  }
  std::memcpy(symbols + kRsData, remainder, 4);
}

// Berlekamp-Massey on S0..S3, Chien search over the 64 positions, then the
// error values from S0 and S1 directly.
RsResult rs_decode_codeword(uint8_t symbols[64]) {
  uint8_t syndrome[4];
  bool clean = true;
  for (int i = 0; i < 4; i++) {
    syndrome[i] = poly_eval(symbols, kRsSymbols, gf_exp(i));
    clean = clean && syndrome[i] == 0;
  }
  if (clean) return {false, 0};

  uint8_t locator[5] = {1, 0, 0, 0, 0};
  uint8_t previous[5] = {1, 0, 0, 0, 0};
  int length = 0, shift = 1;
  uint8_t last_discrepancy = 1;
  for (int r = 0; r < 4; r++) {
    uint8_t discrepancy = syndrome[r];
    for (int i = 1; i <= length; i++) discrepancy ^= gf_mul(locator[i], syndrome[r - i]);
    if (discrepancy == 0) {
      shift++;
      continue;
    }
    uint8_t scale = gf_mul(discrepancy, gf_inv(last_discrepancy));
    uint8_t saved[5];
    std::memcpy(saved, locator, sizeof(saved));
    for (int i = 0; i + shift < 5; i++) locator[i + shift] ^= gf_mul(scale, previous[i]);
    if (2 * length <= r) {
      length = r + 1 - length;
      std::memcpy(previous, saved, sizeof(previous));
      last_discrepancy = discrepancy;
      shift = 1;
    } else {
      shift++;
    }
  }

  int degree = 0;
  for (int i = 4; i > 0; i--)
    if (locator[i]) {
      degree = i;
      break;
    }
  if (length > 2 || degree != length) return {true, 0};

  int positions[2];
  uint8_t locators[2];
  int found = 0;
  for (int j = 0; j < kRsSymbols; j++) {
    uint8_t x_inv = gf_exp(-(63 - j));
    uint8_t value = 0, power = 1;
    for (int i = 0; i <= degree; i++) {
      value ^= gf_mul(locator[i], power);
      power = gf_mul(power, x_inv);
    }
    if (value == 0) {
      if (found == 2) return {true, 0};
      positions[found] = j;
      locators[found] = gf_exp(63 - j);
      found++;
    }
  }
  if (found != degree) return {true, 0};

  uint8_t values[2];
  if (found == 1) {
    values[0] = syndrome[0];
  } else {
    uint8_t sum = locators[0] ^ locators[1];
    values[0] = gf_mul(syndrome[1] ^ gf_mul(syndrome[0], locators[1]), gf_inv(sum));
    values[1] = syndrome[0] ^ values[0];
  }
  uint8_t trial[64];
  std::memcpy(trial, symbols, sizeof(trial));
  for (int k = 0; k < found; k++) {
    if (values[k] == 0) return {true, 0};
    trial[positions[k]] ^= values[k];
  }
  for (int i = 0; i < 4; i++)
    if (poly_eval(trial, kRsSymbols, gf_exp(i)) != 0) return {true, 0};
  std::memcpy(symbols, trial, sizeof(trial));
  return {false, found};
}

void rs_encode(uint8_t flit[256]) {
  for (int c = 0; c < kCodewords; c++) {
    uint8_t symbols[64];
    for (int j = 0; j < kRsSymbols; j++) symbols[j] = flit[4 * j + c];
    rs_encode_codeword(symbols);
    for (int j = kRsData; j < kRsSymbols; j++) flit[4 * j + c] = symbols[j];
  }
}

RsResult rs_decode(uint8_t flit[256]) {
  RsResult total = {false, 0};
  for (int c = 0; c < kCodewords; c++) {
    uint8_t symbols[64];
    for (int j = 0; j < kRsSymbols; j++) symbols[j] = flit[4 * j + c];
    RsResult one = rs_decode_codeword(symbols);
    if (one.uncorrectable) {
      total.uncorrectable = true;
      continue;
    }
    total.corrected_symbols += one.corrected_symbols;
    for (int j = 0; j < kRsSymbols; j++) flit[4 * j + c] = symbols[j];
  }
  return total;
}

void rs_syndromes(const uint8_t flit[256], uint8_t syndromes[4][4]) {
  for (int c = 0; c < kCodewords; c++) {
    uint8_t symbols[64];
    for (int j = 0; j < kRsSymbols; j++) symbols[j] = flit[4 * j + c];
    for (int i = 0; i < 4; i++) syndromes[c][i] = poly_eval(symbols, kRsSymbols, gf_exp(i));
  }
}

uint64_t lcw_pack(const Lcw& lcw) {
  uint64_t value = 0;
  value |= uint64_t(lcw.is_data & 1);
  value |= uint64_t(lcw.seq & 0x3FF) << 1;
  value |= uint64_t(lcw.ack & 0x3FF) << 11;
  value |= uint64_t(lcw.nak_seq & 0x3FF) << 21;
  value |= uint64_t(lcw.nak_gbn & 1) << 31;
  value |= uint64_t(lcw.credit_vc & 0x7) << 32;
  value |= uint64_t(lcw.credit) << 35;
  value |= uint64_t(lcw.slot_vc & 0x7) << 43;
  value |= uint64_t(lcw.slot_count & 0xF) << 46;
  value |= uint64_t(lcw.slot_last & 0x3FFF) << 50;
  return value;
}

Lcw lcw_unpack(uint64_t value) {
  Lcw lcw;
  lcw.is_data = value & 1;
  lcw.seq = (value >> 1) & 0x3FF;
  lcw.ack = (value >> 11) & 0x3FF;
  lcw.nak_seq = (value >> 21) & 0x3FF;
  lcw.nak_gbn = (value >> 31) & 1;
  lcw.credit_vc = (value >> 32) & 0x7;
  lcw.credit = (value >> 35) & 0xFF;
  lcw.slot_vc = (value >> 43) & 0x7;
  lcw.slot_count = (value >> 46) & 0xF;
  lcw.slot_last = (value >> 50) & 0x3FFF;
  return lcw;
}

Lcw lcw_get(const uint8_t flit[256]) {
  uint64_t value = 0;
  for (int i = 0; i < 8; i++) value |= uint64_t(flit[kLcwByte + i]) << (8 * i);
  return lcw_unpack(value);
}

void lcw_put(uint8_t flit[256], const Lcw& lcw) {
  uint64_t value = lcw_pack(lcw);
  for (int i = 0; i < 8; i++) flit[kLcwByte + i] = uint8_t(value >> (8 * i));
}

bool operator==(const Lcw& a, const Lcw& b) { return lcw_pack(a) == lcw_pack(b); }

void flit_build(uint8_t flit[256], const Lcw& lcw, const uint8_t* payload, int slots) {
  std::memset(flit, 0, kFlitBytes);
  if (payload && slots > 0) std::memcpy(flit, payload, size_t(slots) * kSlotBytes);
  lcw_put(flit, lcw);
  crc64_fill(flit);
  rs_encode(flit);
}

void ts_build(const TsWord& ts, uint8_t word[32]) {
  std::memset(word, 0, 32);
  for (int i = 0; i < 8; i++) word[i] = uint8_t(kTsSync >> (8 * i));
  word[8] = ts.type;
  word[9] = ts.lane;
  word[10] = uint8_t(ts.index);
  word[11] = uint8_t(ts.index >> 8);
  word[12] = ts.rx_lane_mask;
  word[13] = ts.max_lanes;
  word[14] = ts.num_vc;
  word[15] = ts.replay_log2;
  word[16] = ts.reorder_log2;
  word[17] = ts.flags;
  word[18] = uint8_t(ts.expected_seq);
  word[19] = uint8_t(ts.expected_seq >> 8);
  word[20] = ts.width;
  uint32_t check = crc32_zlib(word, 28);
  for (int i = 0; i < 4; i++) word[28 + i] = uint8_t(check >> (8 * i));
}

bool ts_parse(const uint8_t word[32], TsWord* ts) {
  for (int i = 0; i < 8; i++)
    if (word[i] != uint8_t(kTsSync >> (8 * i))) return false;
  uint32_t check = 0;
  for (int i = 0; i < 4; i++) check |= uint32_t(word[28 + i]) << (8 * i);
  if (check != crc32_zlib(word, 28)) return false;
  if (ts) {
    ts->type = word[8];
    ts->lane = word[9];
    ts->index = uint16_t(word[10] | (word[11] << 8));
    ts->rx_lane_mask = word[12];
    ts->max_lanes = word[13];
    ts->num_vc = word[14];
    ts->replay_log2 = word[15];
    ts->reorder_log2 = word[16];
    ts->flags = word[17];
    ts->expected_seq = uint16_t(word[18] | (word[19] << 8));
    ts->width = word[20];
  }
  return true;
}

void stripe(const uint8_t flit[256], int /*width*/, uint8_t words[8][32]) {
  for (int s = 0; s < kSegments; s++) std::memcpy(words[s], flit + kLaneBytes * s, kLaneBytes);
}

int lane_stream_byte(int width, int lane, int pos) {
  int word = pos / kLaneBytes;
  return kLaneBytes * lane_segment(lane, word, width) + pos % kLaneBytes;
}

}  // namespace cll_ref

#include <cstdint>
#include <random>
#include <vector>

#include "lgn_header_model.h"
#include "lgn_waveform.h"

namespace lgn {

static int field_value(const std::vector<uint8_t> &bits, int first, int width) {
  int value = 0;
  for (int i = 0; i < width; i++) value = (value << 1) | bits[first + i];
  return value;
}

// word[i] is the coefficient of x^(n-1-i)
static bool zero_syndrome(const std::vector<uint8_t> &word) {
  for (int s : bch_syndromes(word))
    if (s) return false;
  return true;
}

HeaderResult decode_header(const std::vector<int> &soft, int log2n, int guard) {
  const Gf1024 &gf = field();
  const bool long_header = log2n >= 9;
  const int k = long_header ? 168 : 96;
  const int n = k + 80;
  HeaderResult result;

  // soft combining and decision
  std::vector<int> sums(n, 0);
  for (size_t j = 0; j < soft.size(); j++) sums[j % n] += soft[j];
  std::vector<uint8_t> word(n);
  for (int i = 0; i < n; i++) word[i] = sums[i] < 0;

  // locator by the simplified inversionless Berlekamp-Massey steps
  std::vector<int> syndromes = bch_syndromes(word);
  std::vector<int> delta(25, 0), theta(25, 0);
  for (int i = 0; i < 16; i++) delta[i] = theta[i] = syndromes[i];
  delta[24] = theta[24] = 1;
  int gamma = 1;
  int counter = 0;
  for (int step = 0; step < 8; step++) {
    std::vector<int> next(25, 0);
    const int d0 = delta[0];
    for (int i = 0; i < 25; i++) {
      int shifted = i + 2 < 25 ? delta[i + 2] : 0;
      int theta_next = i + 1 < 25 ? theta[i + 1] : 0;
      next[i] = gf.mul(gamma, shifted) ^ gf.mul(d0, theta_next);
    }
    if (d0 != 0 && counter >= 0) {
      for (int i = 0; i < 25; i++) theta[i] = i + 1 < 25 ? delta[i + 1] : 0;
      gamma = d0;
      counter = -counter;
    } else {
      counter += 2;
    }
    delta = next;
  }

  auto fail = [&](int status) {
    HeaderResult failed;
    failed.status = status;
    return failed;
  };

  for (int i = 17; i < 25; i++)
    if (delta[i]) return fail(HDR_FAIL_BCH);
  int degree = 0;
  for (int i = 0; i <= 8; i++)
    if (delta[8 + i]) degree = i;

  // roots over the unshortened positions only
  int roots = 0;
  std::vector<uint8_t> corrected = word;
  for (int position = 0; position < n; position++) {
    int sum = 0;
    for (int d = 0; d <= 8; d++)
      sum ^= gf.mul(delta[8 + d], gf.pow_alpha((1023 - n + position + 1) * d));
    if (sum == 0) {
      roots++;
      corrected[position] ^= 1;
    }
  }
  if (roots != degree) return fail(HDR_FAIL_ROOTS);
  if (!zero_syndrome(corrected)) return fail(HDR_FAIL_SYND);

  std::vector<uint8_t> header(corrected.begin(), corrected.begin() + k);
  if (crc16(header, k - 16) != static_cast<uint16_t>(field_value(header, k - 16, 16)))
    return fail(HDR_FAIL_CRC);

  const int constellation = field_value(header, 0, 2);
  const int num_data = field_value(header, 2, 8);
  const int fft_code = field_value(header, 10, 2);
  const int guard_code = field_value(header, 12, 2);
  if (constellation == 3 || num_data == 0 || guard_code == 3) return fail(HDR_FAIL_FIELD);
  const int expected_fft = log2n >= 8 ? log2n - 8 : log2n - 5;
  if (fft_code != expected_fft || guard_code != guard) return fail(HDR_FAIL_ECHO);

  result.corrected = roots;
  result.header = header;
  return result;
}

}  // namespace lgn

extern "C" {

int lgn_model_sent_bit(int frame, int index);
int lgn_model_header_length(int frame);

// decodes a frame's codeword as sent, with its flipped bits, at full confidence
void lgn_header_model_frame(int frame, int log2n, int guard, int *status, int *corrected) {
  const int k = lgn_model_header_length(frame);
  const int n = k + 80;
  const int data_carriers = log2n >= 10 ? 704 : (log2n == 9 ? 352 : 176);
  std::vector<int> soft(data_carriers);
  for (int j = 0; j < data_carriers; j++) soft[j] = lgn_model_sent_bit(frame, j % n) ? -64 : 64;
  lgn::HeaderResult r = lgn::decode_header(soft, log2n, guard);
  *status = r.status;
  *corrected = r.corrected;
}

// encodes random headers, flips bits and checks the decoder's outcome
int lgn_header_model_selftest() {
  std::mt19937 rng(3);
  int errors = 0;
  for (int trial = 0; trial < 60; trial++) {
    const int log2n = 8 + trial % 3;
    const bool long_header = log2n >= 9;
    const int guard = trial % 3;
    std::vector<uint8_t> user(long_header ? 122 : 50);
    for (auto &bit : user) bit = rng() & 1;
    lgn::HeaderFields fields{static_cast<int>(rng() % 3), 1 + static_cast<int>(rng() % 255),
                             log2n - 8, guard, static_cast<int>(rng() & 0xFFFF)};
    std::vector<uint8_t> word = lgn::bch_encode(lgn::build_header(fields, long_header, user));
    const int n = static_cast<int>(word.size());

    const int flips = trial % 10;
    std::vector<uint8_t> sent = word;
    for (int placed = 0; placed < flips;) {
      int at = static_cast<int>(rng() % n);
      if (sent[at] != word[at]) continue;
      sent[at] ^= 1;
      placed++;
    }
    const int carriers = log2n == 10 ? 704 : (log2n == 9 ? 352 : 176);
    std::vector<int> soft(carriers);
    for (int j = 0; j < carriers; j++) soft[j] = sent[j % n] ? -40 : 40;
    lgn::HeaderResult r = lgn::decode_header(soft, log2n, guard);

    if (flips <= 8 && (r.status != lgn::HDR_OK || r.corrected != flips)) errors++;
    if (flips == 9 && r.status == lgn::HDR_OK) errors++;

    // a wrong guard in the context is an echo failure
    if (flips <= 8 && lgn::decode_header(soft, log2n, (guard + 1) % 3).status != lgn::HDR_FAIL_ECHO)
      errors++;
  }
  return errors;
}

}  // extern "C"

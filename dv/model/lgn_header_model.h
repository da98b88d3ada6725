#ifndef LGN_HEADER_MODEL_H
#define LGN_HEADER_MODEL_H

#include <cstdint>
#include <vector>

namespace lgn {

enum {
  HDR_OK = 0,
  HDR_FAIL_BCH = 1,
  HDR_FAIL_ROOTS = 2,
  HDR_FAIL_SYND = 3,
  HDR_FAIL_CRC = 4,
  HDR_FAIL_ECHO = 5,
  HDR_FAIL_FIELD = 6
};

struct HeaderResult {
  int status = HDR_OK;
  int corrected = 0;
  std::vector<uint8_t> header;
};

// soft values of the signaling symbol's data carriers in carrier order, negative for a 1
HeaderResult decode_header(const std::vector<int> &soft, int log2n, int guard);

}  // namespace lgn

#endif

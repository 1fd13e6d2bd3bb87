// Crafted far streams read from the text files of dv/cases
#pragma once

#include <string>
#include <vector>

#include "tb.h"

struct StreamCase {
  std::string name;  // file name without its extension
  std::string code_name;
  unsigned code = 0;
  std::vector<uint8_t> stream;
  unsigned good_bytes = 0;  // output bytes decoded before the faulting sequence
  // Legal stream of the sequences up to good_bytes, whose first good_bytes liblz4 decodes to the
  // expected lines. It may run past the page, so it needs a larger output buffer.
  std::vector<uint8_t> good_stream;
  bool bad_crc = false;
  int far_slverr_beat = -1;  // 32-byte beat of the stream answered with SLVERR
};

// Error code of a log code name of the register map, 0 when the name is unknown
unsigned error_code_by_name(const std::string& name);

// Fails the test on a line it cannot read
StreamCase read_stream_case(const std::string& path);

// Every *.stream file of a folder, sorted by name
std::vector<StreamCase> read_stream_cases(const std::string& folder);

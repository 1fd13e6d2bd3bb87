// Reference LZ4 block decoder with the checks of the decompressor
#pragma once

#include <array>
#include <cstdint>
#include <string>
#include <vector>

// Values of err_code_e in the package
enum ErrCode : uint32_t {
  ErrNone = 0,
  ErrCrc = 6,
  ErrFmtZeroOffset = 7,
  ErrFmtOffsetRange = 8,
  ErrFmtLiteralOver = 9,
  ErrFmtMatchOver = 10,
  ErrFmtInputOver = 11,
  ErrFmtEndRule = 12,
  ErrFmtShort = 13,
  ErrFarSlverr = 14,
  ErrJobTimeout = 16,
};

const char* err_name(uint32_t code);
bool is_format_error(uint32_t code);

constexpr int kPageBytes = 4096;

struct RefDecode {
  uint32_t code = ErrNone;  // first fault, ErrNone when the block decodes to 4,096 bytes
  int produced = 0;         // bytes written before the fault
  int sequences = 0;
  std::array<uint8_t, kPageBytes> out{};
};

// Decodes as LZ4_decompress_safe does at 4,096 bytes of capacity, except that
// a zero offset is a fault. A read at or past unreadable_from (a far SLVERR
// beat) is a fault of its own. Where one sequence breaks several rules, the
// code is the first in the order of the interface specification (Far-tier
// streams, Format errors).
RefDecode ref_decode(const uint8_t* src, int length, int unreadable_from = 1 << 30);

// Sequence-level stream writer for crafted streams
struct Sequence {
  std::vector<uint8_t> literals;
  uint32_t offset = 0;
  uint32_t match = 0;  // total match length, 0 for the last sequence
};

std::vector<uint8_t> encode_sequences(const std::vector<Sequence>& sequences);

// Positions of the fields of a stream, for crafted mutations
struct SequenceFields {
  int token = 0;
  int offset = -1;        // stream position of the offset, -1 for the last sequence
  int match_length = -1;  // first match-length extension byte, -1 if none
  int output = 0;         // output position of the match
};
std::vector<SequenceFields> parse_fields(const uint8_t* src, int length);

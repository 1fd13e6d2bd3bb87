// Reference LZ4 block decoder with the checks of the decompressor
#include "lz4_ref.h"

const char* err_name(uint32_t code) {
  switch (code) {
    case ErrNone: return "ErrNone";
    case 1: return "ErrMetaCorrected";
    case 2: return "ErrMetaUncorrected";
    case 3: return "ErrMetaRange";
    case 4: return "ErrMetaFillSlverr";
    case 5: return "ErrMetaWbSlverr";
    case ErrCrc: return "ErrCrc";
    case ErrFmtZeroOffset: return "ErrFmtZeroOffset";
    case ErrFmtOffsetRange: return "ErrFmtOffsetRange";
    case ErrFmtLiteralOver: return "ErrFmtLiteralOver";
    case ErrFmtMatchOver: return "ErrFmtMatchOver";
    case ErrFmtInputOver: return "ErrFmtInputOver";
    case ErrFmtEndRule: return "ErrFmtEndRule";
    case ErrFmtShort: return "ErrFmtShort";
    case ErrFarSlverr: return "ErrFarSlverr";
    case 15: return "ErrNearSlverr";
    case ErrJobTimeout: return "ErrJobTimeout";
    default: return "unexpected code";
  }
}

bool is_format_error(uint32_t code) {
  return code >= ErrFmtZeroOffset && code <= ErrFmtShort;
}

namespace {

constexpr int kLastLiterals = 5;
constexpr int kMatchLimit = 12;
constexpr int kMinMatch = 4;

struct Reader {
  const uint8_t* src;
  int length;
  int unreadable_from;
  bool far_error = false;

  uint8_t at(int position) {
    if (position >= unreadable_from) far_error = true;
    return src[position];
  }
};

}  // namespace

RefDecode ref_decode(const uint8_t* src, int length, int unreadable_from) {
  RefDecode result;
  Reader in{src, length, unreadable_from};
  int ip = 0;
  int op = 0;

  auto fail = [&](uint32_t code) {
    result.code = in.far_error ? ErrFarSlverr : code;
    result.produced = op;
    return result;
  };

  if (length <= 0) return fail(ErrFmtInputOver);

  // Each sequence is checked in stream order, and its first broken rule is the fault
  while (true) {
    uint8_t token = in.at(ip++);
    if (in.far_error) return fail(ErrFarSlverr);
    int literals = token >> 4;

    // Literal length field, every byte at or below L-16. The count is checked
    // against the page byte by byte, so a field can fault before its end.
    if (literals == 15) {
      uint8_t extra;
      do {
        if (ip > length - 16) return fail(ErrFmtInputOver);
        extra = in.at(ip++);
        if (in.far_error) return fail(ErrFarSlverr);
        literals += extra;
        if (op + literals > kPageBytes) return fail(ErrFmtLiteralOver);
      } while (extra == 255);
    }

    // Literal run. One that ends exactly at L is the last sequence.
    int literal_end = ip + literals;
    int match_start = op + literals;
    if (literal_end > length) return fail(ErrFmtInputOver);
    if (match_start > kPageBytes) return fail(ErrFmtLiteralOver);
    bool last = literal_end == length;
    if (!last && (match_start > kPageBytes - kMatchLimit || length - literal_end < 8)) return fail(ErrFmtEndRule);
    for (int i = 0; i < literals; ++i) {
      if (ip >= unreadable_from) return fail(ErrFarSlverr);
      result.out[op++] = src[ip++];
    }
    if (last) break;

    // Offset
    int offset = in.at(ip) | (in.at(ip + 1) << 8);
    ip += 2;
    if (in.far_error) return fail(ErrFarSlverr);
    if (offset == 0) return fail(ErrFmtZeroOffset);
    if (offset > op) return fail(ErrFmtOffsetRange);

    // Match length field, every byte at or below L-5 and checked against the page byte by byte
    int match_end = op + (token & 15) + kMinMatch;
    if ((token & 15) == 15) {
      uint8_t extra;
      do {
        if (ip > length - kLastLiterals) return fail(ErrFmtInputOver);
        extra = in.at(ip++);
        if (in.far_error) return fail(ErrFarSlverr);
        match_end += extra;
        if (match_end > kPageBytes) return fail(ErrFmtMatchOver);
      } while (extra == 255);
    }
    if (match_end > kPageBytes) return fail(ErrFmtMatchOver);
    if (match_end > kPageBytes - kLastLiterals) return fail(ErrFmtEndRule);
    for (; op < match_end; ++op) result.out[op] = result.out[op - offset];
    result.sequences++;
  }

  result.sequences++;
  result.produced = op;
  if (op != kPageBytes) result.code = ErrFmtShort;
  return result;
}

std::vector<uint8_t> encode_sequences(const std::vector<Sequence>& sequences) {
  std::vector<uint8_t> out;
  auto put_length = [&](uint32_t rest) {
    while (rest >= 255) {
      out.push_back(255);
      rest -= 255;
    }
    out.push_back(uint8_t(rest));
  };
  for (const Sequence& sequence : sequences) {
    uint32_t literals = uint32_t(sequence.literals.size());
    uint32_t match_code = sequence.match ? sequence.match - kMinMatch : 0;
    uint8_t token = uint8_t((literals < 15 ? literals : 15) << 4);
    token |= uint8_t(sequence.match ? (match_code < 15 ? match_code : 15) : 0);
    out.push_back(token);
    if (literals >= 15) put_length(literals - 15);
    out.insert(out.end(), sequence.literals.begin(), sequence.literals.end());
    if (!sequence.match) continue;
    out.push_back(uint8_t(sequence.offset));
    out.push_back(uint8_t(sequence.offset >> 8));
    if (match_code >= 15) put_length(match_code - 15);
  }
  return out;
}

std::vector<SequenceFields> parse_fields(const uint8_t* src, int length) {
  std::vector<SequenceFields> fields;
  int ip = 0;
  int op = 0;
  while (ip < length) {
    SequenceFields field;
    field.token = ip;
    uint8_t token = src[ip++];
    int literals = token >> 4;
    if (literals == 15) {
      uint8_t extra = 255;
      while (extra == 255 && ip < length) {
        extra = src[ip++];
        literals += extra;
      }
    }
    ip += literals;
    op += literals;
    field.output = op;
    if (ip + 2 > length) {
      fields.push_back(field);
      break;
    }
    field.offset = ip;
    ip += 2;
    int match = token & 15;
    if (match == 15) {
      field.match_length = ip;
      uint8_t extra = 255;
      while (extra == 255 && ip < length) {
        extra = src[ip++];
        match += extra;
      }
    }
    op += match + kMinMatch;
    fields.push_back(field);
  }
  return fields;
}

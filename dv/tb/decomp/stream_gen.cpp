// Compressed and mutated streams for the decompressor testbench
#include "stream_gen.h"

#include <lz4.h>
#include <lz4hc.h>
#include <zlib.h>

#include "lz4_ref.h"

uint32_t stream_crc(const std::vector<uint8_t>& stream) {
  return uint32_t(crc32(0L, stream.data(), uInt(stream.size())));
}

std::string to_hex(const std::vector<uint8_t>& bytes) {
  static const char digits[] = "0123456789abcdef";
  std::string text;
  text.reserve(2 * bytes.size());
  for (uint8_t b : bytes) {
    text.push_back(digits[b >> 4]);
    text.push_back(digits[b & 15]);
  }
  return text;
}

const std::vector<uint8_t>& StreamFactory::compressed(size_t page, int level) {
  auto key = std::make_pair(page, level);
  auto found = cache_.find(key);
  if (found != cache_.end()) return found->second;

  std::vector<uint8_t> out(LZ4_compressBound(kPageBytes));
  const char* src = reinterpret_cast<const char*>(pages_[page].bytes.data());
  char* dst = reinterpret_cast<char*>(out.data());
  int size = level == 0 ? LZ4_compress_default(src, dst, kPageBytes, int(out.size()))
                        : LZ4_compress_HC(src, dst, kPageBytes, int(out.size()), level);
  out.resize(size > 0 && size <= kStreamMaxBytes ? size_t(size) : 0);
  return cache_.emplace(key, std::move(out)).first->second;
}

std::pair<size_t, const std::vector<uint8_t>*> StreamFactory::fitting(size_t start, int level) {
  for (size_t step = 0; step < pages_.size(); ++step) {
    size_t page = (start + step) % pages_.size();
    const std::vector<uint8_t>& stream = compressed(page, level);
    if (!stream.empty()) return {page, &stream};
  }
  return {0, nullptr};
}

namespace {

const int kLevels[] = {0, 0, 0, 3, 6, 9, 12};

int craft_offset(SplitMix64& rng, int output) {
  switch (rng.below(7)) {
    case 0: return output;
    case 1: return output + 1;
    case 2: return output + 1 + int(rng.below(64));
    case 3: return 1 + int(rng.below(15));
    case 4: return 65535;
    case 5: return int(rng.below(output + 32));
    default: return int(rng.below(65536));
  }
}

uint8_t craft_length_byte(SplitMix64& rng) {
  switch (rng.below(4)) {
    case 0: return 255;
    case 1: return 0;
    default: return uint8_t(rng.next());
  }
}

}  // namespace

StreamCase StreamFactory::fuzz_case(uint64_t seed, uint64_t index) {
  SplitMix64 rng(seed * 0x9e3779b97f4a7c15ULL + index * 0xd1b54a32d192ed03ULL + 1);
  StreamCase result;

  // Source stream
  int level = kLevels[rng.below(sizeof kLevels / sizeof kLevels[0])];
  auto [page, stream] = fitting(rng.below(uint32_t(pages_.size())), level);
  result.stream = *stream;
  result.crc = stream_crc(result.stream);
  result.origin = pages_[page].source + (level ? " hc" + std::to_string(level) : " default");

  // Mutations, none for about one stream in seven
  int mutations = rng.chance(14) ? 0 : 1 + int(rng.below(3)) / 2;
  std::vector<uint8_t>& bytes = result.stream;
  for (int m = 0; m < mutations && !bytes.empty(); ++m) {
    int size = int(bytes.size());
    std::vector<SequenceFields> fields = parse_fields(bytes.data(), size);
    const SequenceFields& field = fields[rng.below(uint32_t(fields.size()))];
    switch (rng.below(9)) {
      case 0:
      case 1: {
        int flips = 1 + int(rng.below(8));
        for (int f = 0; f < flips; ++f) bytes[rng.below(size)] ^= uint8_t(1u << rng.below(8));
        result.origin += " flip" + std::to_string(flips);
        break;
      }
      case 2: {
        int keep = rng.chance(50) ? size - 1 - int(rng.below(std::min(size - 1, 16) + 1))
                                  : 1 + int(rng.below(size));
        keep = std::max(1, std::min(keep, size));
        bytes.resize(keep);
        result.origin += " truncate" + std::to_string(keep);
        break;
      }
      case 3:
      case 4: {
        if (field.offset < 0) break;
        int offset = craft_offset(rng, field.output);
        bytes[field.offset] = uint8_t(offset);
        bytes[field.offset + 1] = uint8_t(offset >> 8);
        result.origin += " offset" + std::to_string(offset) + "@" + std::to_string(field.offset);
        break;
      }
      case 5: {
        bytes[field.token] = uint8_t((rng.below(16) << 4) | (bytes[field.token] & 15));
        result.origin += " literal-nibble@" + std::to_string(field.token);
        break;
      }
      case 6: {
        bytes[field.token] = uint8_t((bytes[field.token] & 0xf0) | rng.below(16));
        result.origin += " match-nibble@" + std::to_string(field.token);
        break;
      }
      case 7: {
        bool literal_extended = (bytes[field.token] >> 4) == 15 && field.token + 1 < size;
        int at = field.match_length >= 0 && (!literal_extended || rng.chance(50))
                     ? field.match_length
                     : literal_extended ? field.token + 1 : -1;
        if (at < 0) break;
        bytes[at] = craft_length_byte(rng);
        result.origin += " length-byte@" + std::to_string(at);
        break;
      }
      default: {
        int grow = 1 + int(rng.below(64));
        if (size + grow > kStreamMaxBytes) grow = kStreamMaxBytes - size;
        for (int g = 0; g < grow; ++g) bytes.push_back(uint8_t(rng.next()));
        result.origin += " append" + std::to_string(grow);
        break;
      }
    }
    result.mutated = true;
  }

  // CRC of the mutated stream, or the stale one about one time in seven
  if (result.mutated) {
    if (rng.chance(14)) {
      result.crc_kept = true;
      result.origin += " stale-crc";
    } else {
      result.crc = stream_crc(bytes);
    }
  }

  // Far SLVERR on a beat
  if (rng.chance(3)) {
    int beats = (int(bytes.size()) + 31) / 32;
    result.slverr_beat = rng.chance(30) ? beats - 1 : int(rng.below(beats));
    result.origin += " slverr" + std::to_string(result.slverr_beat);
  }
  return result;
}

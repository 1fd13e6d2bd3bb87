// Compressed and mutated streams for the decompressor testbench
#pragma once

#include <cstdint>
#include <map>
#include <string>
#include <utility>
#include <vector>

#include "corpus.h"

constexpr int kStreamMaxBytes = 3584;

struct StreamCase {
  std::string origin;
  std::vector<uint8_t> stream;
  uint32_t crc = 0;         // CRC given at setup
  int slverr_beat = -1;     // far beat that answers SLVERR, -1 for none
  bool mutated = false;
  bool crc_kept = false;    // mutated stream with the CRC of the original
};

uint32_t stream_crc(const std::vector<uint8_t>& stream);

// Levels: 0 is LZ4_compress_default, 3 to 12 are LZ4_compress_HC levels
class StreamFactory {
 public:
  explicit StreamFactory(const std::vector<Page>& pages) : pages_(pages) {}

  // Empty when the stream would pass 3,584 bytes
  const std::vector<uint8_t>& compressed(size_t page, int level);

  // A stream of a corpus page at or under 3,584 bytes, cycling from page
  // index start; level drawn by the caller
  std::pair<size_t, const std::vector<uint8_t>*> fitting(size_t start, int level);

  // Stream number index of the fuzz run with this seed; any shard rebuilds it alone
  StreamCase fuzz_case(uint64_t seed, uint64_t index);

  const std::vector<Page>& pages() const { return pages_; }

 private:
  const std::vector<Page>& pages_;
  std::map<std::pair<size_t, int>, std::vector<uint8_t>> cache_;
};

std::string to_hex(const std::vector<uint8_t>& bytes);

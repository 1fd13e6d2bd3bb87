// Common types and helpers of the top-level testbench
#pragma once

#include <array>
#include <cstdarg>
#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <functional>
#include <map>
#include <memory>
#include <string>
#include <vector>

#include "corpus.h"

using Line = std::array<uint8_t, 64>;

constexpr unsigned kLineBytes = 64;
constexpr unsigned kPageBytes = 4096;
constexpr unsigned kLinesPerPage = 64;
constexpr unsigned kSectorBytes = 512;
constexpr unsigned kStreamMax = 3584;

enum Resp : uint8_t { kOkay = 0, kExokay = 1, kSlverr = 2, kDecerr = 3 };
enum Burst : uint8_t { kFixed = 0, kIncr = 1, kWrap = 2 };

[[noreturn]] void tb_fail(const char* format, ...);
void tb_note(const char* format, ...);
uint64_t tb_cycle();

#define TB_CHECK(cond, ...)  \
  do {                       \
    if (!(cond)) tb_fail(__VA_ARGS__); \
  } while (0)

inline uint64_t page_of(uint64_t host_addr) { return host_addr >> 12; }
inline unsigned line_of(uint64_t host_addr) { return (host_addr >> 6) & 63; }

// Deterministic filler for memory nobody wrote, so a stray read is visible
inline uint8_t garbage_byte(uint64_t addr) {
  uint64_t z = addr * 0x9e3779b97f4a7c15ULL + 0x1234567;
  z = (z ^ (z >> 29)) * 0xbf58476d1ce4e5b9ULL;
  return uint8_t(z >> 40);
}

struct Rng {
  SplitMix64 mix;
  explicit Rng(uint64_t seed) : mix(seed) {}
  uint64_t next() { return mix.next(); }
  uint32_t below(uint32_t bound) { return mix.below(bound); }
  uint32_t range(uint32_t low, uint32_t high) { return low + below(high - low + 1); }
  bool chance(uint32_t percent) { return mix.chance(percent); }
};

// Metadata entry fields and the (128,120) SECDED code, written from the specification
#pragma once

#include "tb.h"

enum PageState : uint8_t { kZero = 0, kNear = 1, kFar = 2, kQuarantined = 3 };

const char* state_name(unsigned state);

struct EntryFields {
  unsigned state = kZero;
  bool referenced = false;
  bool incompressible = false;
  uint32_t frame = 0;
  uint32_t sector = 0;
  unsigned size_class = 0;
  unsigned length = 0;
  uint32_t crc = 0;
  uint32_t reserved = 0;
};

// 128-bit entry as two words, bit 0 of lo is bit 0 of byte 0
struct Entry128 {
  uint64_t lo = 0;
  uint64_t hi = 0;
  bool bit(unsigned i) const { return i < 64 ? (lo >> i) & 1 : (hi >> (i - 64)) & 1; }
  void set(unsigned i, bool v) {
    uint64_t& word = i < 64 ? lo : hi;
    uint64_t mask = 1ULL << (i & 63);
    word = v ? (word | mask) : (word & ~mask);
  }
  void flip(unsigned i) { set(i, !bit(i)); }
  void put(unsigned low, unsigned width, uint64_t value) {
    for (unsigned b = 0; b < width; b++) set(low + b, (value >> b) & 1);
  }
  uint64_t get(unsigned low, unsigned width) const {
    uint64_t value = 0;
    for (unsigned b = 0; b < width; b++) value |= uint64_t(bit(low + b)) << b;
    return value;
  }
  void to_bytes(uint8_t* out) const {
    for (int i = 0; i < 8; i++) out[i] = uint8_t(lo >> (8 * i));
    for (int i = 0; i < 8; i++) out[8 + i] = uint8_t(hi >> (8 * i));
  }
  static Entry128 from_bytes(const uint8_t* in) {
    Entry128 e;
    for (int i = 0; i < 8; i++) e.lo |= uint64_t(in[i]) << (8 * i);
    for (int i = 0; i < 8; i++) e.hi |= uint64_t(in[8 + i]) << (8 * i);
    return e;
  }
};

Entry128 pack_fields(const EntryFields& fields);
EntryFields unpack_fields(const Entry128& entry);

// Encode sets bits 127:120 from bits 119:0
Entry128 secded_encode(Entry128 entry);

struct SecdedResult {
  enum Kind { kClean, kCorrected, kDouble } kind = kClean;
  unsigned syndrome = 0;  // {q, s}
  Entry128 corrected;
};
SecdedResult secded_decode(const Entry128& entry);

inline Entry128 encode_entry(const EntryFields& fields) { return secded_encode(pack_fields(fields)); }

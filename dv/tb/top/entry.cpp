#include "entry.h"

namespace {

constexpr unsigned kDataBits = 120;

// Hamming position of each data bit
struct Positions {
  unsigned of_data[kDataBits];
  int data_at[128];
  Positions() {
    for (int& d : data_at) d = -1;
    unsigned index = 0;
    for (unsigned position = 1; position < 128; position++) {
      if ((position & (position - 1)) == 0) continue;
      of_data[index] = position;
      data_at[position] = int(index);
      index++;
    }
  }
};

const Positions& positions() {
  static const Positions table;
  return table;
}

unsigned position_bits(const Entry128& entry) {
  unsigned bits = 0;
  for (unsigned i = 0; i < kDataBits; i++)
    if (entry.bit(i)) bits ^= positions().of_data[i];
  return bits & 0x7f;
}

}  // namespace

const char* state_name(unsigned state) {
  static const char* names[] = {"ZERO", "NEAR", "FAR", "QUARANTINED"};
  return names[state & 3];
}

Entry128 pack_fields(const EntryFields& f) {
  Entry128 e;
  e.put(0, 2, f.state);
  e.put(2, 1, f.referenced);
  e.put(3, 1, f.incompressible);
  e.put(4, 25, f.frame);
  e.put(29, 29, f.sector);
  e.put(58, 3, f.size_class);
  e.put(61, 12, f.length);
  e.put(73, 32, f.crc);
  e.put(105, 15, f.reserved);
  return e;
}

EntryFields unpack_fields(const Entry128& e) {
  EntryFields f;
  f.state = unsigned(e.get(0, 2));
  f.referenced = e.get(2, 1);
  f.incompressible = e.get(3, 1);
  f.frame = uint32_t(e.get(4, 25));
  f.sector = uint32_t(e.get(29, 29));
  f.size_class = unsigned(e.get(58, 3));
  f.length = unsigned(e.get(61, 12));
  f.crc = uint32_t(e.get(73, 32));
  f.reserved = uint32_t(e.get(105, 15));
  return f;
}

Entry128 secded_encode(Entry128 e) {
  unsigned check = position_bits(e);
  e.put(120, 7, check);
  unsigned parity = 0;
  for (unsigned i = 0; i < 127; i++) parity ^= e.bit(i);
  e.set(127, parity);
  return e;
}

SecdedResult secded_decode(const Entry128& e) {
  SecdedResult result;
  unsigned s = (position_bits(e) ^ unsigned(e.get(120, 7))) & 0x7f;
  unsigned q = 0;
  for (unsigned i = 0; i < 128; i++) q ^= e.bit(i);
  result.syndrome = (q << 7) | s;
  result.corrected = e;
  if (q == 0 && s == 0) {
    result.kind = SecdedResult::kClean;
  } else if (q == 1) {
    result.kind = SecdedResult::kCorrected;
    if (s == 0) {
      result.corrected.flip(127);
    } else if ((s & (s - 1)) == 0) {
      unsigned k = __builtin_ctz(s);
      result.corrected.flip(120 + k);
    } else {
      result.corrected.flip(unsigned(positions().data_at[s]));
    }
  } else {
    result.kind = SecdedResult::kDouble;
  }
  return result;
}

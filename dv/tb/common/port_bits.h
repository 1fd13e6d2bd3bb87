// Field access on flattened packed-struct ports of a Verilated model
#pragma once

#include <cstddef>
#include <cstdint>

#include "verilated.h"

// Scalar ports (CData, SData, IData, QData)
template <typename T>
inline void put_bits(T& port, unsigned lsb, unsigned width, uint64_t value) {
  uint64_t mask = width >= 64 ? ~0ULL : ((1ULL << width) - 1);
  uint64_t word = uint64_t(port);
  word = (word & ~(mask << lsb)) | ((value & mask) << lsb);
  port = T(word);
}

template <typename T>
inline uint64_t get_bits(const T& port, unsigned lsb, unsigned width) {
  uint64_t mask = width >= 64 ? ~0ULL : ((1ULL << width) - 1);
  return (uint64_t(port) >> lsb) & mask;
}

// Wide ports, 32-bit words, least significant word first
template <std::size_t N>
inline void put_bits(VlWide<N>& port, unsigned lsb, unsigned width, uint64_t value) {
  for (unsigned i = 0; i < width; ++i) {
    unsigned bit = lsb + i;
    uint32_t mask = 1u << (bit % 32);
    if ((value >> i) & 1) {
      port[bit / 32] |= mask;
    } else {
      port[bit / 32] &= ~mask;
    }
  }
}

template <std::size_t N>
inline uint64_t get_bits(const VlWide<N>& port, unsigned lsb, unsigned width) {
  uint64_t value = 0;
  for (unsigned i = 0; i < width; ++i) {
    unsigned bit = lsb + i;
    value |= uint64_t((port[bit / 32] >> (bit % 32)) & 1) << i;
  }
  return value;
}

// Byte strings, byte 0 in the lowest bits of the field
template <std::size_t N>
inline void put_bytes(VlWide<N>& port, unsigned lsb, const uint8_t* bytes, std::size_t count) {
  if (lsb % 32 == 0) {
    for (std::size_t i = 0; i < count; ++i) {
      unsigned bit = lsb + unsigned(8 * i);
      uint32_t& word = port[bit / 32];
      word = (word & ~(0xffu << (bit % 32))) | (uint32_t(bytes[i]) << (bit % 32));
    }
    return;
  }
  for (std::size_t i = 0; i < count; ++i) put_bits(port, lsb + unsigned(8 * i), 8, bytes[i]);
}

template <std::size_t N>
inline void get_bytes(const VlWide<N>& port, unsigned lsb, uint8_t* bytes, std::size_t count) {
  if (lsb % 32 == 0) {
    for (std::size_t i = 0; i < count; ++i) {
      unsigned bit = lsb + unsigned(8 * i);
      bytes[i] = uint8_t(port[bit / 32] >> (bit % 32));
    }
    return;
  }
  for (std::size_t i = 0; i < count; ++i) bytes[i] = uint8_t(get_bits(port, lsb + unsigned(8 * i), 8));
}

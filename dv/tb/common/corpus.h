// Page corpus built from files on the machine
#pragma once

#include <array>
#include <cstdint>
#include <cstdio>
#include <string>
#include <vector>

enum class PageClass { Elf, Python, Zero, Random, Repeat };

struct Page {
  std::string source;
  std::array<uint8_t, 4096> bytes;
  PageClass kind = PageClass::Elf;
};

struct CorpusOptions {
  std::vector<std::string> elf_dirs = {"/usr/bin", "/usr/lib/x86_64-linux-gnu"};
  std::vector<std::string> python_globs = {"/usr/lib/python3*"};
  size_t elf_pages = 256;
  size_t python_pages = 256;
  size_t pages_per_file = 2;
  size_t zero_pages = 8;
  size_t random_pages = 16;
  size_t repeat_pages = 16;
  uint64_t seed = 1;
};

// Throws std::runtime_error when the machine cannot supply the pages asked for
std::vector<Page> build_corpus(const CorpusOptions& options);

const char* page_class_name(PageClass kind);

// Files the pages came from, sorted and without repeats
std::vector<std::string> corpus_files(const std::vector<Page>& pages);

void print_corpus_summary(FILE* out, const std::vector<Page>& pages, bool list_files);

// Shared deterministic generator, so every bench draws the same sequence on every host
struct SplitMix64 {
  uint64_t state;
  explicit SplitMix64(uint64_t seed) : state(seed) {}
  uint64_t next() {
    uint64_t z = (state += 0x9e3779b97f4a7c15ULL);
    z = (z ^ (z >> 30)) * 0xbf58476d1ce4e5b9ULL;
    z = (z ^ (z >> 27)) * 0x94d049bb133111ebULL;
    return z ^ (z >> 31);
  }
  uint32_t below(uint32_t bound) { return bound ? uint32_t(next() % bound) : 0; }
  bool chance(uint32_t percent) { return below(100) < percent; }
};

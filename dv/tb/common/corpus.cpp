// Page corpus built from files on the machine
#include "corpus.h"

#include <glob.h>

#include <algorithm>
#include <filesystem>
#include <map>
#include <set>
#include <stdexcept>

namespace fs = std::filesystem;

namespace {

constexpr size_t kPageBytes = 4096;

uint64_t fnv1a(const std::string& text) {
  uint64_t hash = 0xcbf29ce484222325ULL;
  for (unsigned char c : text) {
    hash ^= c;
    hash *= 0x100000001b3ULL;
  }
  return hash;
}

bool has_elf_magic(const fs::path& path) {
  FILE* file = std::fopen(path.c_str(), "rb");
  if (!file) return false;
  unsigned char magic[4] = {0, 0, 0, 0};
  size_t got = std::fread(magic, 1, 4, file);
  std::fclose(file);
  return got == 4 && magic[0] == 0x7f && magic[1] == 'E' && magic[2] == 'L' && magic[3] == 'F';
}

// Regular files under root, symlinks resolved, sorted so the walk order of
// the file system never changes the corpus
template <typename Keep>
void collect(const fs::path& root, bool recursive, Keep keep, std::set<std::string>& found) {
  std::error_code error;
  if (!fs::is_directory(root, error)) return;
  auto visit = [&](const fs::directory_entry& entry) {
    std::error_code entry_error;
    if (!entry.is_regular_file(entry_error)) return;
    fs::path real = fs::canonical(entry.path(), entry_error);
    if (entry_error) return;
    if (fs::file_size(real, entry_error) < 2 * kPageBytes || entry_error) return;
    if (keep(real)) found.insert(real.string());
  };
  if (recursive) {
    fs::recursive_directory_iterator walk(root, fs::directory_options::skip_permission_denied, error);
    for (; !error && walk != fs::recursive_directory_iterator(); walk.increment(error)) visit(*walk);
  } else {
    fs::directory_iterator walk(root, fs::directory_options::skip_permission_denied, error);
    for (; !error && walk != fs::directory_iterator(); walk.increment(error)) visit(*walk);
  }
}

std::vector<std::string> shuffled(const std::set<std::string>& files, uint64_t seed) {
  std::vector<std::string> order(files.begin(), files.end());
  SplitMix64 rng(seed);
  for (size_t i = order.size(); i > 1; --i) std::swap(order[i - 1], order[rng.next() % i]);
  return order;
}

bool all_zero(const std::array<uint8_t, kPageBytes>& bytes) {
  return std::all_of(bytes.begin(), bytes.end(), [](uint8_t b) { return b == 0; });
}

// Take up to per_file distinct nonzero pages from each file in turn
void take_pages(const std::vector<std::string>& files, PageClass kind, size_t wanted,
                size_t per_file, uint64_t seed, std::vector<Page>& pages) {
  size_t taken = 0;
  for (const std::string& path : files) {
    if (taken == wanted) break;
    FILE* file = std::fopen(path.c_str(), "rb");
    if (!file) continue;
    std::error_code error;
    size_t page_count = fs::file_size(path, error) / kPageBytes;
    SplitMix64 rng(seed ^ fnv1a(path));
    std::set<size_t> used;
    size_t from_file = 0;
    for (size_t attempt = 0; attempt < 4 * per_file && from_file < per_file && taken < wanted;
         ++attempt) {
      size_t index = rng.next() % page_count;
      if (!used.insert(index).second) continue;
      Page page;
      page.kind = kind;
      if (std::fseek(file, long(index * kPageBytes), SEEK_SET) != 0) continue;
      if (std::fread(page.bytes.data(), 1, kPageBytes, file) != kPageBytes) continue;
      if (all_zero(page.bytes)) continue;
      page.source = path + "@" + std::to_string(index * kPageBytes);
      pages.push_back(page);
      ++from_file;
      ++taken;
    }
    std::fclose(file);
  }
  if (taken < wanted) {
    throw std::runtime_error(std::string("corpus: only ") + std::to_string(taken) + " of " +
                             std::to_string(wanted) + " " + page_class_name(kind) +
                             " pages found on this machine");
  }
}

void fill_repeat(Page& page, size_t variant, SplitMix64& rng) {
  // Periods around the match-offset corner cases, then longer records
  static const size_t periods[] = {1, 2, 3, 4, 5, 7, 8, 12, 15, 16, 17, 31, 64, 100, 257, 1000};
  size_t period = periods[variant % (sizeof periods / sizeof periods[0])];
  std::vector<uint8_t> unit(period);
  for (auto& b : unit) b = uint8_t(rng.next() | 1);
  for (size_t i = 0; i < kPageBytes; ++i) page.bytes[i] = unit[i % period];

  // Every second page gets a counter field in each record, as in a table of structs
  if (variant % 2 && period >= 8) {
    for (size_t i = 0, n = 0; i + 4 <= kPageBytes; i += period, ++n) {
      page.bytes[i] = uint8_t(n);
      page.bytes[i + 1] = uint8_t(n >> 8);
    }
  }
  page.source = "repeat:period=" + std::to_string(period) + (variant % 2 ? "+counter" : "");
}

}  // namespace

const char* page_class_name(PageClass kind) {
  switch (kind) {
    case PageClass::Elf: return "elf";
    case PageClass::Python: return "python";
    case PageClass::Zero: return "zero";
    case PageClass::Random: return "random";
    case PageClass::Repeat: return "repeat";
  }
  return "unknown";
}

std::vector<Page> build_corpus(const CorpusOptions& options) {
  std::vector<Page> pages;

  // ELF files
  std::set<std::string> elf_files;
  for (const std::string& dir : options.elf_dirs) {
    collect(dir, true, has_elf_magic, elf_files);
  }
  if (options.elf_pages && elf_files.empty()) {
    throw std::runtime_error("corpus: no ELF files found in the ELF directories");
  }
  take_pages(shuffled(elf_files, options.seed), PageClass::Elf, options.elf_pages,
             options.pages_per_file, options.seed, pages);

  // Python sources
  std::set<std::string> python_files;
  for (const std::string& pattern : options.python_globs) {
    glob_t matches{};
    if (glob(pattern.c_str(), 0, nullptr, &matches) == 0) {
      for (size_t i = 0; i < matches.gl_pathc; ++i) {
        collect(matches.gl_pathv[i], true,
                [](const fs::path& path) { return path.extension() == ".py"; }, python_files);
      }
    }
    globfree(&matches);
  }
  if (options.python_pages && python_files.empty()) {
    throw std::runtime_error("corpus: no Python sources of two pages or more found");
  }
  take_pages(shuffled(python_files, options.seed + 1), PageClass::Python, options.python_pages,
             options.pages_per_file, options.seed + 1, pages);

  // Synthetic pages
  SplitMix64 rng(options.seed * 0x2545f4914f6cdd1dULL + 7);
  for (size_t i = 0; i < options.zero_pages; ++i) {
    Page page;
    page.kind = PageClass::Zero;
    page.bytes.fill(0);
    page.source = "zero";
    pages.push_back(page);
  }
  for (size_t i = 0; i < options.random_pages; ++i) {
    Page page;
    page.kind = PageClass::Random;
    for (size_t j = 0; j < kPageBytes; j += 8) {
      uint64_t word = rng.next();
      for (size_t k = 0; k < 8; ++k) page.bytes[j + k] = uint8_t(word >> (8 * k));
    }
    page.source = "random:" + std::to_string(i);
    pages.push_back(page);
  }
  for (size_t i = 0; i < options.repeat_pages; ++i) {
    Page page;
    page.kind = PageClass::Repeat;
    fill_repeat(page, i, rng);
    pages.push_back(page);
  }
  return pages;
}

std::vector<std::string> corpus_files(const std::vector<Page>& pages) {
  std::set<std::string> files;
  for (const Page& page : pages) {
    if (page.kind != PageClass::Elf && page.kind != PageClass::Python) continue;
    files.insert(page.source.substr(0, page.source.rfind('@')));
  }
  return {files.begin(), files.end()};
}

void print_corpus_summary(FILE* out, const std::vector<Page>& pages, bool list_files) {
  std::map<std::string, size_t> counts;
  for (const Page& page : pages) counts[page_class_name(page.kind)]++;
  std::vector<std::string> files = corpus_files(pages);
  std::fprintf(out, "corpus: %zu pages from %zu files (", pages.size(), files.size());
  bool first = true;
  for (const auto& [name, count] : counts) {
    std::fprintf(out, "%s%s %zu", first ? "" : ", ", name.c_str(), count);
    first = false;
  }
  std::fprintf(out, ")\n");
  if (list_files) {
    for (const std::string& file : files) std::fprintf(out, "corpus file: %s\n", file.c_str());
  }
}

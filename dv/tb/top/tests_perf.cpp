#include <lz4.h>

#include <algorithm>
#include <array>
#include <cstdio>
#include <cstring>
#include <filesystem>
#include <map>
#include <set>
#include <stdexcept>
#include <string>

#include "Vmtc_top.h"
#include "mtc_regs.h"
#include "tests.h"

namespace {

constexpr unsigned kSourceMigrate = 3;
constexpr uint64_t kFarLatencyTarget = 420;

// Single-line reads over the pages, lines per cycle from the first AR to the last beat
double measure_reads(Bench& bench, const std::vector<uint64_t>& pages, unsigned count) {
  std::vector<HostTxnPtr> reads;
  for (unsigned i = 0; i < count; i++) {
    reads.push_back(line_read(uint8_t(bench.rng.below(256)), pages[bench.rng.below(unsigned(pages.size()))],
                              bench.rng.below(64), 1));
    bench.host.push(reads.back());
  }
  bench.drain();
  uint64_t first = ~0ULL, last = 0;
  for (auto& txn : reads) {
    first = std::min(first, txn->accept_cycle);
    last = std::max(last, txn->done_cycle);
  }
  return double(count) / double(last - first + 1);
}

void warm(Bench& bench, const std::vector<uint64_t>& pages) {
  for (uint64_t page : pages) bench.host.push(line_read(uint8_t(page), page, 0, 1));
  bench.drain();
}

// Output bytes of each sequence of an LZ4 block
std::vector<unsigned> lz4_outputs(const std::vector<uint8_t>& block) {
  size_t at = 0;
  std::vector<unsigned> outputs;
  auto length = [&](unsigned nibble) {
    size_t total = nibble;
    if (nibble == 15)
      while (at < block.size()) {
        uint8_t more = block[at++];
        total += more;
        if (more != 255) break;
      }
    return total;
  };
  while (at < block.size()) {
    uint8_t token = block[at++];
    size_t literals = length(token >> 4);
    at += literals;
    if (at >= block.size()) {
      outputs.push_back(unsigned(literals));
      break;
    }
    at += 2;
    outputs.push_back(unsigned(literals + length(token & 15) + 4));
  }
  return outputs;
}

// Decode cycles of the parser and planner alone, as the architecture describes them. Literal windows, extension
// runs and stream arrival are left out, so the figure only ranks pages for simulation.
unsigned planner_cycles(const std::vector<unsigned>& outputs) {
  size_t pushed = 0, head = 0;
  unsigned left = 0, cycle = 0;
  bool current = false;
  std::vector<unsigned> pushed_at(outputs.size());
  auto ready = [&](size_t index) { return index < pushed && pushed_at[index] < cycle; };
  while (head < outputs.size() || current) {
    cycle++;

    // One beat: the current sequence, then up to three more while each ends inside it
    if (!current && ready(head)) {
      left = outputs[head++];
      current = true;
    }
    if (current) {
      unsigned position = std::min(16u, left);
      left -= position;
      for (unsigned merged = 1; left == 0 && merged < 4 && position < 16 && ready(head); merged++) {
        left = outputs[head++];
        unsigned take = std::min(16 - position, left);
        left -= take;
        position += take;
      }
      current = left != 0;
    }

    // Parser: three sequences a cycle into a 16-entry queue
    for (unsigned i = 0; i < 3 && pushed < outputs.size() && pushed - head < 16; i++) pushed_at[pushed++] = cycle;
  }
  return cycle;
}

std::vector<uint8_t> lz4_block(const PageBytes& page) {
  std::vector<uint8_t> out(LZ4_compressBound(4096));
  int length = LZ4_compress_default(reinterpret_cast<const char*>(page.data()), reinterpret_cast<char*>(out.data()),
                                    4096, int(out.size()));
  out.resize(length > 0 ? size_t(length) : 0);
  return out;
}

// Of all pages of the ELF files under dirs, the keep pages with the highest planner estimate
std::vector<Page> slowest_elf_pages(const std::vector<std::string>& dirs, size_t keep, size_t& scanned) {
  namespace fs = std::filesystem;
  scanned = 0;
  if (!keep) return {};
  std::set<std::string> files;
  for (const auto& dir : dirs) {
    std::error_code error;
    fs::recursive_directory_iterator walk(dir, fs::directory_options::skip_permission_denied, error);
    for (; !error && walk != fs::recursive_directory_iterator(); walk.increment(error)) {
      std::error_code entry_error;
      if (!walk->is_regular_file(entry_error)) continue;
      fs::path real = fs::canonical(walk->path(), entry_error);
      if (!entry_error && fs::file_size(real, entry_error) >= 8192 && !entry_error) files.insert(real.string());
    }
  }

  // A min-heap on the estimate holds the pages kept so far
  using Entry = std::pair<unsigned, Page>;
  auto later = [](const Entry& a, const Entry& b) { return a.first > b.first; };
  std::vector<Entry> heap;
  std::set<std::array<uint8_t, 4096>> kept;
  std::vector<char> contents;
  for (const auto& path : files) {
    FILE* file = std::fopen(path.c_str(), "rb");
    if (!file) continue;
    std::error_code error;
    contents.resize(fs::file_size(path, error));
    size_t got = std::fread(contents.data(), 1, contents.size(), file);
    std::fclose(file);
    if (got < 8192 || std::memcmp(contents.data(), "\x7f" "ELF", 4) != 0) continue;
    for (size_t offset = 0; offset + 4096 <= got; offset += 4096) {
      Page page;
      page.kind = PageClass::Elf;
      std::memcpy(page.bytes.data(), contents.data() + offset, 4096);
      if (std::all_of(page.bytes.begin(), page.bytes.end(), [](uint8_t byte) { return byte == 0; })) continue;
      auto block = lz4_block(page.bytes);
      if (block.empty() || block.size() > kStreamMax) continue;
      scanned++;
      unsigned estimate = planner_cycles(lz4_outputs(block));
      if (heap.size() == keep && estimate <= heap.front().first) continue;
      if (!kept.insert(page.bytes).second) continue;
      page.source = path + "@" + std::to_string(offset);
      heap.push_back({estimate, page});
      std::push_heap(heap.begin(), heap.end(), later);
      if (heap.size() > keep) {
        std::pop_heap(heap.begin(), heap.end(), later);
        kept.erase(heap.back().second.bytes);
        heap.pop_back();
      }
    }
  }
  std::vector<Page> pages;
  for (auto& entry : heap) pages.push_back(entry.second);
  return pages;
}

// Port timestamps of one far read: metadata fill, far AR, first and last far beat, and the frame write of line 63
struct FarMarks {
  uint64_t fill = 0, far_ar = 0, far_first = 0, far_last = 0, line = 0;

  void clear() { fill = far_ar = far_first = far_last = line = 0; }

  // With whole_bursts a frame write burst counts when it ends at line 63, otherwise when it starts there
  void attach(Bench& bench, bool whole_bursts) {
    bench.near.on_last_r = [this](uint8_t id, uint64_t, unsigned) {
      if ((id >> 6) == 0) fill = tb_cycle();
    };
    bench.near.on_aw = [this, whole_bursts](uint8_t id, uint64_t addr, unsigned len) {
      uint64_t end = addr % 4096 + 64 * (whole_bursts ? len + 1 : 1);
      if ((id >> 6) == kSourceMigrate && end == 4096) line = tb_cycle();
    };
    bench.far.on_ar = [this](uint8_t, uint64_t, unsigned) {
      if (!far_ar) far_ar = tb_cycle();
    };
    bench.far.on_first_r = [this](uint8_t, uint64_t, uint64_t) {
      if (!far_first) far_first = tb_cycle();
    };
    bench.far.on_last_r = [this](uint8_t, uint64_t, unsigned) { far_last = tb_cycle(); };
  }

  static void detach(Bench& bench) {
    bench.near.on_last_r = nullptr;
    bench.near.on_aw = nullptr;
    bench.far.on_ar = nullptr;
    bench.far.on_first_r = nullptr;
    bench.far.on_last_r = nullptr;
  }
};

// Stages of a far read in order, each measured from the mark before it
constexpr unsigned kStages = 6;
const char* const stage_names[kStages] = {"AR to fill", "fill to far AR", "far AR to first beat",
                                          "first beat to line 63", "last beat to line 63", "line 63 to R"};

}  // namespace

// Uniformly random near reads: warm consecutive pages, a random page set, and cold metadata
TOP_TEST(perf_near_throughput) {
  Layout& layout = bench.model.layout;
  layout.page_count = 32768;
  layout.frame_count = 12288;
  bench.clear_table();
  std::vector<uint64_t> consecutive, random_set, cold_set;
  for (uint64_t page = 0; page < 4096; page++) consecutive.push_back(page);
  std::vector<uint64_t> pool;
  for (uint64_t page = 4096; page < layout.page_count; page++) pool.push_back(page);
  for (size_t i = pool.size(); i > 1; i--) std::swap(pool[i - 1], pool[bench.rng.below(unsigned(i))]);
  random_set.assign(pool.begin(), pool.begin() + 4096);
  cold_set.assign(pool.begin() + 4096, pool.begin() + 8192);
  for (auto* set : {&consecutive, &random_set, &cold_set})
    for (uint64_t page : *set) bench.preload_near(page, random_page(bench.rng));
  fixed_latency(bench.near, 60);
  bench.start();
  full_speed_host(bench);
  unsigned count = unsigned(bench.args.num("count", 4096));

  warm(bench, consecutive);
  double warm_rate = measure_reads(bench, consecutive, count);
  warm(bench, random_set);
  double random_rate = measure_reads(bench, random_set, count);
  double cold_rate = measure_reads(bench, cold_set, count);
  tb_note("perf_near_throughput: %.3f lines/cycle on 4,096 consecutive warm pages (target 0.9), %.3f on a random "
          "warm set of 4,096 pages, %.3f with cold metadata, 60-cycle near model, %u reads each",
          warm_rate, random_rate, cold_rate, count);
  print_stats(bench, "perf_near_throughput");
  TB_CHECK(warm_rate >= 0.9, "throughput %.3f lines/cycle is below 0.9", warm_rate);
}

// Uniformly random reads over a random set of 4,096 warm pages of a 65,536-page table
TOP_TEST(perf_near_random) {
  Layout& layout = bench.model.layout;
  layout.page_count = 65536;
  bench.clear_table();
  std::vector<uint64_t> pool;
  for (uint64_t page = 0; page < layout.page_count; page++) pool.push_back(page);
  for (size_t i = pool.size(); i > 1; i--) std::swap(pool[i - 1], pool[bench.rng.below(unsigned(i))]);
  std::vector<uint64_t> pages(pool.begin(), pool.begin() + 4096);
  for (uint64_t page : pages) bench.preload_near(page, random_page(bench.rng));
  fixed_latency(bench.near, 60);
  bench.start();
  full_speed_host(bench);
  warm(bench, pages);

  // Under uniform references a set of k > 4 pages keeps 4 of them whatever it evicts, so 1 - 4/k of its reads miss
  std::vector<unsigned> set_pages(1024, 0);
  for (uint64_t page : pages) set_pages[page % 1024]++;
  double expected_misses = 0;
  for (unsigned count : set_pages)
    if (count > 4) expected_misses += double(count - 4) / double(pages.size());

  // Metadata fills, by the table line they read
  std::multimap<uint64_t, uint64_t> fills;
  bench.near.on_ar = [&](uint8_t id, uint64_t addr, unsigned) {
    if ((id >> 6) == 0) fills.insert({addr / 64, tb_cycle()});
  };

  uint64_t held = 0, full = 0, cycles = 0;
  bench.on_cycle = [&] {
    Vmtc_top* t = bench.top;
    cycles++;
    held += t->host_arvalid_i && !t->host_arready_o;
    full += bench.host.reads_outstanding() >= 64;
  };
  const unsigned count = unsigned(bench.args.num("count", 4000));
  std::vector<HostTxnPtr> reads;
  for (unsigned i = 0; i < count; i++) {
    reads.push_back(line_read(uint8_t(bench.rng.below(256)), pages[bench.rng.below(unsigned(pages.size()))],
                              bench.rng.below(64), 1));
    bench.host.push(reads.back());
  }
  bench.drain();
  bench.near.on_ar = nullptr;
  bench.on_cycle = nullptr;

  // A read counts as a miss when a fill of its table line went out while it waited
  uint64_t first = ~0ULL, last = 0;
  std::vector<uint64_t> hit_latency, miss_latency;
  for (auto& read : reads) {
    TB_CHECK(read->rresp[0] == kOkay && !read->rpoison[0], "read of page %llu answered %u",
             (unsigned long long)read->page(), read->rresp[0]);
    first = std::min(first, read->accept_cycle);
    last = std::max(last, read->done_cycle);
    bool missed = false;
    auto range = fills.equal_range(layout.entry_addr(read->page()) / 64);
    for (auto it = range.first; it != range.second; ++it)
      missed |= it->second >= read->accept_cycle && it->second <= read->first_cycle;
    (missed ? miss_latency : hit_latency).push_back(read->first_cycle - read->accept_cycle);
  }

  auto mean = [](const std::vector<uint64_t>& values) {
    double total = 0;
    for (uint64_t value : values) total += double(value);
    return values.empty() ? 0.0 : total / double(values.size());
  };
  double rate = double(count) / double(last - first + 1);
  tb_note("perf_near_random: %.3f lines/cycle over %u reads of 4,096 random warm pages (target 0.9), 60-cycle near "
          "model",
          rate, count);
  tb_note("perf_near_random: %zu metadata fills, %.1f%% of reads (%.1f%% expected from the set occupancy)", fills.size(),
          100.0 * double(fills.size()) / double(count), 100.0 * expected_misses);
  tb_note("perf_near_random: AR to first beat on a hit mean %.1f median %llu, on a miss mean %.1f median %llu (%zu "
          "reads)",
          mean(hit_latency), (unsigned long long)median(hit_latency), mean(miss_latency),
          (unsigned long long)median(miss_latency), miss_latency.size());
  tb_note("perf_near_random: AR held by the block %llu of %llu cycles, %.1f per fill, the host at 64 reads %llu cycles",
          (unsigned long long)held, (unsigned long long)cycles, double(held) / double(std::max<size_t>(fills.size(), 1)),
          (unsigned long long)full);
  print_stats(bench, "perf_near_random");
  TB_CHECK(rate >= 0.9, "throughput %.3f lines/cycle is below 0.9", rate);
}

// Cycles added to the near latency on a metadata hit, one read at a time
TOP_TEST(perf_hit_latency) {
  bench.clear_table();
  preload_near_range(bench, 0, 64);
  fixed_latency(bench.near, 60);
  bench.start();
  full_speed_host(bench);
  std::vector<uint64_t> pages;
  for (uint64_t page = 0; page < 64; page++) pages.push_back(page);
  warm(bench, pages);

  uint64_t near_latency = 0;
  bench.near.on_first_r = [&](uint8_t id, uint64_t, uint64_t ar_cycle) {
    if ((id >> 6) == 1) near_latency = tb_cycle() - ar_cycle;
  };
  std::vector<uint64_t> added;
  for (unsigned i = 0; i < 256; i++) {
    unsigned lines = 1 + bench.rng.below(4);
    auto read = line_read(uint8_t(i), bench.rng.below(64), bench.rng.below(65 - lines), lines);
    near_latency = 0;
    bench.host.push(read);
    bench.drain();
    TB_CHECK(near_latency, "read %u reached no near read", i);
    added.push_back(read->first_cycle - read->accept_cycle - near_latency);
    if (added.back() > 6)
      tb_note("perf_hit_latency: read %u of page %llu line %u took %llu cycles over a near latency of %llu", i,
              (unsigned long long)read->page(), read->first_line(),
              (unsigned long long)(read->first_cycle - read->accept_cycle), (unsigned long long)near_latency);
  }
  uint64_t worst = *std::max_element(added.begin(), added.end());
  tb_note("perf_hit_latency: cycles added on a metadata hit: max %llu, median %llu over %zu reads (target 6)",
          (unsigned long long)worst, (unsigned long long)median(added), added.size());
  TB_CHECK(worst <= 6, "a metadata hit added %llu cycles", (unsigned long long)worst);
}

// Last line of an LZ4_compress_default page: AR to first beat, with a hit and with a miss
TOP_TEST(perf_far_latency) {
  const unsigned per_class = unsigned(bench.args.num("pages", 16));
  const unsigned near_pages = 4 * per_class + 8;
  bench.model.layout.frame_count = near_pages;
  bench.clear_table();
  preload_near_range(bench, 0, near_pages);

  // Compressible ELF and Python pages: one group warms, one stays cold
  std::vector<std::pair<uint64_t, PageClass>> warm_pages, cold_pages;
  uint64_t next_page = 256;
  for (PageClass kind : {PageClass::Elf, PageClass::Python}) {
    unsigned taken = 0;
    for (auto& page : corpus_pages()) {
      if (page.kind != kind || taken == 2 * per_class) continue;
      auto bytes = std::make_shared<PageBytes>(page.bytes);
      std::vector<char> out(LZ4_compressBound(4096));
      int length = LZ4_compress_default(reinterpret_cast<const char*>(bytes->data()), out.data(), 4096, int(out.size()));
      if (length <= 0 || length > int(kStreamMax)) continue;
      uint64_t number = next_page++;
      bench.preload_far(number, bytes);
      (taken < per_class ? warm_pages : cold_pages).push_back({number, kind});
      taken++;
    }
    TB_CHECK(taken == 2 * per_class, "corpus has only %u compressible %s pages", taken, page_class_name(kind));
  }
  fixed_latency(bench.near, 60);
  fixed_latency(bench.far, 60);
  bench.start();
  full_speed_host(bench);

  FarMarks marks;
  marks.attach(bench, false);

  struct Split {
    std::vector<uint64_t> stage[kStages];
    uint64_t worst = 0;
    uint64_t worst_stage[kStages] = {};
  } split_hit, split_miss;

  Split* split = nullptr;
  auto measure = [&](uint64_t page) {
    auto read = line_read(uint8_t(page), page, 63, 1);
    marks.clear();
    bench.host.push(read);
    bench.drain();
    uint64_t total = read->first_cycle - read->accept_cycle;
    if (split && marks.far_ar && marks.line) {
      uint64_t fill = marks.fill > read->accept_cycle ? marks.fill : read->accept_cycle;
      uint64_t values[kStages] = {fill - read->accept_cycle, marks.far_ar - fill, marks.far_first - marks.far_ar,
                                  marks.line - marks.far_first, marks.line - marks.far_last,
                                  read->first_cycle - marks.line};
      for (unsigned i = 0; i < kStages; i++) split->stage[i].push_back(values[i]);
      if (total >= split->worst) {
        split->worst = total;
        std::copy(values, values + kStages, split->worst_stage);
      }
    }
    return total;
  };
  auto print_split = [&](const char* what, const Split& figures) {
    std::string text;
    for (unsigned i = 0; i < kStages; i++) {
      const auto& values = figures.stage[i];
      char part[96];
      std::snprintf(part, sizeof part, "%s%s %llu/%llu/%llu", i ? ", " : "", stage_names[i],
                    (unsigned long long)median(values),
                    (unsigned long long)(values.empty() ? 0 : *std::max_element(values.begin(), values.end())),
                    (unsigned long long)figures.worst_stage[i]);
      text += part;
    }
    tb_note("perf_far_latency: %s, median/max/in the slowest read: %s", what, text.c_str());
  };
  struct Figures {
    std::vector<uint64_t> all, elf, python;
    void add(PageClass kind, uint64_t value) {
      all.push_back(value);
      (kind == PageClass::Elf ? elf : python).push_back(value);
    }
    uint64_t worst() const { return all.empty() ? 0 : *std::max_element(all.begin(), all.end()); }
    void print(const char* what) const {
      tb_note("perf_far_latency: %s: max %llu median %llu (ELF max %llu median %llu, Python max %llu median %llu)",
              what, (unsigned long long)worst(), (unsigned long long)median(all),
              (unsigned long long)(elf.empty() ? 0 : *std::max_element(elf.begin(), elf.end())),
              (unsigned long long)median(elf),
              (unsigned long long)(python.empty() ? 0 : *std::max_element(python.begin(), python.end())),
              (unsigned long long)median(python));
    }
  } serve_hit, promote_hit, promote_miss;

  // No free frame: the first read is served and leaves the entry cached as FAR
  for (auto& [page, kind] : warm_pages) {
    bench.host.push(line_read(1, page, 0, 1));
    bench.drain();
    serve_hit.add(kind, measure(page));
  }

  // Free every frame, then promote with a hit and with a miss
  for (uint64_t page = 0; page < near_pages; page++) {
    bench.command(MTC_OP_RELEASE, page);
    bench.model.release(page, bench.cycle);
  }
  bench.run_until([&] { return bench.apb_read(MTC_FREE_FRAMES) == near_pages; }, 20000, "released frames to return");
  split = &split_hit;
  for (auto& [page, kind] : warm_pages) promote_hit.add(kind, measure(page));
  split = &split_miss;
  for (auto& [page, kind] : cold_pages) promote_miss.add(kind, measure(page));
  split = nullptr;
  FarMarks::detach(bench);

  serve_hit.print("serve job, metadata hit");
  promote_hit.print("promotion, metadata hit");
  promote_miss.print("promotion, metadata miss");
  print_split("promotion, metadata hit", split_hit);
  print_split("promotion, metadata miss", split_miss);
  auto counters = bench.read_counters();
  tb_note("perf_far_latency: SERVE %u PROMOTION %u", counters[MTC_CNT_SERVE], counters[MTC_CNT_PROMOTION]);
  TB_CHECK(counters[MTC_CNT_SERVE] >= warm_pages.size(), "the warm-up reads were not served");
  TB_CHECK(promote_hit.worst() <= 420, "last line took %llu cycles with a metadata hit",
           (unsigned long long)promote_hit.worst());
  TB_CHECK(promote_miss.worst() <= 420, "last line took %llu cycles with a metadata miss",
           (unsigned long long)promote_miss.worst());
  bench.audit();
}

// The far-page latency of perf_far_latency with a metadata miss, on every page of a larger corpus and on the pages
// of all the ELF files that the planner estimate ranks slowest
TOP_TEST(perf_far_latency_dense) {
  CorpusOptions options;
  options.elf_pages = bench.args.num("elf_pages", 1024);
  options.python_pages = bench.args.num("python_pages", 256);
  std::vector<Page> corpus;
  try {
    corpus = build_corpus(options);
  } catch (const std::exception& error) {
    tb_fail("%s", error.what());
  }

  size_t scanned = 0;
  std::vector<Page> pool = slowest_elf_pages(options.elf_dirs, bench.args.num("ranked", 256), scanned);

  struct Candidate {
    const Page* page;
    unsigned sequences, estimate;
    size_t length;
    uint64_t number = 0, cycles = 0;
    uint64_t stage[kStages] = {};
  };
  std::set<std::array<uint8_t, 4096>> seen;
  auto candidates_of = [&](const std::vector<Page>& pages) {
    std::vector<Candidate> found;
    for (auto& page : pages) {
      if (!seen.insert(page.bytes).second) continue;
      auto block = lz4_block(page.bytes);
      if (block.empty() || block.size() > kStreamMax) continue;
      auto outputs = lz4_outputs(block);
      found.push_back(Candidate{&page, unsigned(outputs.size()), planner_cycles(outputs), block.size()});
    }
    return found;
  };
  std::vector<Candidate> candidates = candidates_of(corpus);
  const size_t whole = candidates.size();
  std::vector<Candidate> ranked = candidates_of(pool);
  std::sort(ranked.begin(), ranked.end(), [](const Candidate& a, const Candidate& b) { return a.estimate > b.estimate; });
  candidates.insert(candidates.end(), ranked.begin(), ranked.end());
  tb_note("perf_far_latency_dense: %zu compressible pages of a corpus of %zu, and the %zu other pages with the highest "
          "planner estimate (%u to %u cycles) of all %zu compressible pages of the ELF files",
          whole, corpus.size(), ranked.size(), ranked.empty() ? 0 : ranked.back().estimate,
          ranked.empty() ? 0 : ranked.front().estimate, scanned);
  const unsigned shown = unsigned(bench.args.num("pages", 16));
  TB_CHECK(candidates.size() >= shown, "only %zu compressible pages", candidates.size());

  // Every page is read once, so each read finds its entry cold
  bench.clear_table();
  for (size_t i = 0; i < candidates.size(); i++) {
    candidates[i].number = 256 + i;
    bench.preload_far(candidates[i].number, std::make_shared<PageBytes>(candidates[i].page->bytes));
  }
  fixed_latency(bench.near, 60);
  fixed_latency(bench.far, 60);
  bench.start();
  full_speed_host(bench);

  FarMarks marks;
  marks.attach(bench, true);
  for (auto& candidate : candidates) {
    auto read = line_read(uint8_t(candidate.number), candidate.number, 63, 1);
    marks.clear();
    bench.host.push(read);
    bench.drain();
    TB_CHECK(read->rresp[0] == kOkay && !read->rpoison[0], "read of %s answered %u",
             candidate.page->source.c_str(), read->rresp[0]);
    TB_CHECK(marks.fill > read->accept_cycle && marks.far_ar && marks.far_first && marks.line,
             "read of %s found its entry cached or reached no frame write of line 63", candidate.page->source.c_str());
    candidate.cycles = read->first_cycle - read->accept_cycle;
    uint64_t values[kStages] = {marks.fill - read->accept_cycle,   marks.far_ar - marks.fill,
                                marks.far_first - marks.far_ar,    marks.line - marks.far_first,
                                marks.line - marks.far_last,       read->first_cycle - marks.line};
    std::copy(values, values + kStages, candidate.stage);
  }
  FarMarks::detach(bench);

  // Slowest pages first, and the densest page for comparison
  std::vector<uint64_t> cycles;
  for (auto& candidate : candidates) cycles.push_back(candidate.cycles);
  uint64_t corpus_worst = *std::max_element(cycles.begin(), cycles.begin() + whole);
  auto densest = *std::max_element(candidates.begin(), candidates.end(), [](const Candidate& a, const Candidate& b) {
    return a.sequences < b.sequences;
  });
  std::stable_sort(candidates.begin(), candidates.end(),
                   [](const Candidate& a, const Candidate& b) { return a.cycles > b.cycles; });
  unsigned over = unsigned(std::count_if(cycles.begin(), cycles.end(), [](uint64_t value) {
    return value > kFarLatencyTarget;
  }));
  tb_note("perf_far_latency_dense: %zu pages, metadata miss, AR to first beat of line 63 max %llu (%llu on the corpus "
          "pages) median %llu, %u over %llu",
          candidates.size(), (unsigned long long)candidates[0].cycles, (unsigned long long)corpus_worst,
          (unsigned long long)median(cycles), over, (unsigned long long)kFarLatencyTarget);
  tb_note("perf_far_latency_dense: the page with the most sequences, %s (%u in %zu bytes), took %llu",
          densest.page->source.c_str(), densest.sequences, densest.length, (unsigned long long)densest.cycles);
  for (unsigned i = 0; i < shown; i++) {
    auto& candidate = candidates[i];
    tb_note("perf_far_latency_dense: %llu cycles, %s, %u sequences in %zu bytes, planner estimate %u",
            (unsigned long long)candidate.cycles, candidate.page->source.c_str(), candidate.sequences, candidate.length,
            candidate.estimate);
  }
  std::string text;
  for (unsigned i = 0; i < kStages; i++)
    text += std::string(i ? ", " : "") + stage_names[i] + " " + std::to_string(candidates[0].stage[i]);
  tb_note("perf_far_latency_dense: the slowest read: %s", text.c_str());

  auto counters = bench.read_counters();
  TB_CHECK(counters[MTC_CNT_PROMOTION] == candidates.size(), "PROMOTION %u, expected %zu", counters[MTC_CNT_PROMOTION],
           candidates.size());
  bench.audit();
  TB_CHECK(candidates[0].cycles <= kFarLatencyTarget, "last line of %s took %llu cycles with a metadata miss",
           candidates[0].page->source.c_str(), (unsigned long long)candidates[0].cycles);
}

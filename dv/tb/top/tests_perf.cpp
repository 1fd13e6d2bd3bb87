#include <lz4.h>

#include <algorithm>
#include <array>
#include <cstdio>
#include <set>
#include <stdexcept>
#include <string>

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

// Sequences of an LZ4 block, one per token
unsigned lz4_sequences(const std::vector<uint8_t>& block) {
  size_t at = 0;
  unsigned sequences = 0;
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
    sequences++;
    at += length(token >> 4);
    if (at >= block.size()) break;
    at += 2;
    length(token & 15);
  }
  return sequences;
}

std::vector<uint8_t> lz4_block(const PageBytes& page) {
  std::vector<uint8_t> out(LZ4_compressBound(4096));
  int length = LZ4_compress_default(reinterpret_cast<const char*>(page.data()), reinterpret_cast<char*>(out.data()),
                                    4096, int(out.size()));
  out.resize(length > 0 ? size_t(length) : 0);
  return out;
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

// The far-page latency of perf_far_latency on the ELF pages whose LZ4_compress_default blocks hold the
// most sequences
TOP_TEST(perf_far_latency_dense) {
  CorpusOptions options;
  options.elf_pages = bench.args.num("elf_pages", 1024);
  options.python_pages = 0;
  options.zero_pages = options.random_pages = options.repeat_pages = 0;
  std::vector<Page> corpus;
  try {
    corpus = build_corpus(options);
  } catch (const std::exception& error) {
    tb_fail("%s", error.what());
  }
  struct Dense {
    const Page* page;
    unsigned sequences;
    size_t length;
  };
  std::vector<Dense> ranked;
  std::set<std::array<uint8_t, 4096>> seen;
  for (auto& page : corpus) {
    if (!seen.insert(page.bytes).second) continue;
    auto block = lz4_block(page.bytes);
    if (block.empty() || block.size() > kStreamMax) continue;
    ranked.push_back(Dense{&page, lz4_sequences(block), block.size()});
  }
  std::sort(ranked.begin(), ranked.end(), [](const Dense& a, const Dense& b) {
    return a.sequences != b.sequences ? a.sequences > b.sequences : a.page->source < b.page->source;
  });
  const unsigned count = unsigned(bench.args.num("pages", 16));
  TB_CHECK(ranked.size() >= count, "only %zu compressible ELF pages", ranked.size());
  unsigned typical = ranked[ranked.size() / 2].sequences;
  ranked.resize(count);
  std::string counts;
  for (auto& dense : ranked) counts += " " + std::to_string(dense.sequences) + "/" + std::to_string(dense.length);
  tb_note("perf_far_latency_dense: %zu ELF pages, median %u sequences, the %u with the most (sequences/stream "
          "bytes):%s",
          corpus.size(), typical, count, counts.c_str());

  // Every page twice: one copy is served once to warm its entry, the other stays cold
  const unsigned near_pages = 2 * count + 8;
  bench.model.layout.frame_count = near_pages;
  bench.clear_table();
  preload_near_range(bench, 0, near_pages);
  std::vector<uint64_t> warm_pages, cold_pages;
  for (unsigned i = 0; i < count; i++) {
    auto bytes = std::make_shared<PageBytes>(ranked[i].page->bytes);
    bench.preload_far(256 + i, bytes);
    warm_pages.push_back(256 + i);
    bench.preload_far(512 + i, bytes);
    cold_pages.push_back(512 + i);
  }
  fixed_latency(bench.near, 60);
  fixed_latency(bench.far, 60);
  bench.start();
  full_speed_host(bench);

  FarMarks marks;
  marks.attach(bench, true);

  struct Split {
    std::vector<uint64_t> totals;
    std::vector<uint64_t> stage[kStages];
    uint64_t worst = 0, worst_page = 0;
    uint64_t worst_stage[kStages] = {};
  } hit, miss;
  auto measure = [&](uint64_t page, Split& split) {
    auto read = line_read(uint8_t(page), page, 63, 1);
    marks.clear();
    bench.host.push(read);
    bench.drain();
    TB_CHECK(read->rresp[0] == kOkay && !read->rpoison[0], "read of page %llu answered %u", (unsigned long long)page,
             read->rresp[0]);
    uint64_t total = read->first_cycle - read->accept_cycle;
    split.totals.push_back(total);
    uint64_t fill = std::max(marks.fill, read->accept_cycle);
    uint64_t values[kStages] = {fill - read->accept_cycle,        marks.far_ar - fill,
                                marks.far_first - marks.far_ar,   marks.line - marks.far_first,
                                marks.line - marks.far_last,      read->first_cycle - marks.line};
    bool complete = marks.far_ar && marks.far_first && marks.line;
    for (unsigned i = 0; complete && i < kStages; i++) split.stage[i].push_back(values[i]);
    if (total >= split.worst) {
      split.worst = total;
      split.worst_page = page;
      for (unsigned i = 0; i < kStages; i++) split.worst_stage[i] = complete ? values[i] : 0;
    }
  };
  auto print = [&](const char* what, const Split& split) {
    std::string text;
    for (unsigned i = 0; i < kStages; i++) {
      char part[96];
      std::snprintf(part, sizeof part, "%s%s %llu/%llu/%llu", i ? ", " : "", stage_names[i],
                    (unsigned long long)median(split.stage[i]), (unsigned long long)largest(split.stage[i]),
                    (unsigned long long)split.worst_stage[i]);
      text += part;
    }
    tb_note("perf_far_latency_dense: %s: AR to first beat of line 63 max %llu (page %llu) median %llu (target %llu)",
            what, (unsigned long long)split.worst, (unsigned long long)split.worst_page,
            (unsigned long long)median(split.totals), (unsigned long long)kFarLatencyTarget);
    tb_note("perf_far_latency_dense: %s, median/max/in the slowest read: %s", what, text.c_str());
  };

  // Serve jobs warm the entries, then every frame is released and the pages are promoted
  for (uint64_t page : warm_pages) {
    bench.host.push(line_read(1, page, 0, 1));
    bench.drain();
  }
  for (uint64_t page = 0; page < near_pages; page++) {
    bench.command(MTC_OP_RELEASE, page);
    bench.model.release(page, bench.cycle);
  }
  bench.run_until([&] { return bench.apb_read(MTC_FREE_FRAMES) == near_pages; }, 20000, "released frames to return");
  for (uint64_t page : warm_pages) measure(page, hit);
  for (uint64_t page : cold_pages) measure(page, miss);
  FarMarks::detach(bench);

  print("promotion, metadata hit", hit);
  print("promotion, metadata miss", miss);
  auto counters = bench.read_counters();
  tb_note("perf_far_latency_dense: SERVE %u PROMOTION %u", counters[MTC_CNT_SERVE], counters[MTC_CNT_PROMOTION]);
  TB_CHECK(counters[MTC_CNT_SERVE] >= count, "the warm-up reads were not served (SERVE %u)", counters[MTC_CNT_SERVE]);
  TB_CHECK(counters[MTC_CNT_PROMOTION] == 2 * count, "PROMOTION %u, expected %u", counters[MTC_CNT_PROMOTION],
           2 * count);
  TB_CHECK(miss.worst <= kFarLatencyTarget, "last line took %llu cycles with a metadata miss (page %llu)",
           (unsigned long long)miss.worst, (unsigned long long)miss.worst_page);
  TB_CHECK(hit.worst <= kFarLatencyTarget, "last line took %llu cycles with a metadata hit (page %llu)",
           (unsigned long long)hit.worst, (unsigned long long)hit.worst_page);
  bench.audit();
}

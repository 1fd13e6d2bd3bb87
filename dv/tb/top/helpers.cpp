#include <algorithm>

#include "mtc_regs.h"
#include "tests.h"

HostTxnPtr random_txn(Rng& rng, uint64_t page, const TrafficOptions& options) {
  bool write = rng.chance(options.write_percent);
  uint8_t id = uint8_t(rng.below(options.ids));
  unsigned size = 6;
  unsigned burst = kIncr;
  unsigned len = 0;
  uint64_t offset = 0;
  if (options.full_lines) {
    len = rng.below(std::min(options.max_len, 63u) + 1);
    offset = 64 * rng.below(64 - len);
  } else {
    if (rng.chance(options.narrow_percent)) size = rng.below(6);
    unsigned pick = rng.below(10);
    burst = pick < 6 ? kIncr : pick < 8 ? kWrap : kFixed;
    unsigned bytes = 1u << size;
    if (burst == kIncr) {
      unsigned most = std::min<unsigned>({options.max_len, 255u, 4096u / bytes - 1});
      len = rng.below(most + 1);
      uint64_t span = uint64_t(len + 1) * bytes;
      offset = bytes * rng.below(unsigned((4096 - span) / bytes + 1));
      if (size > 0 && rng.chance(20)) offset += rng.below(bytes);
    } else if (burst == kWrap) {
      len = (2u << rng.below(4)) - 1;
      offset = bytes * rng.below(4096 / bytes);
    } else {
      len = rng.below(16);
      offset = bytes * rng.below(4096 / bytes);
      if (size > 0 && rng.chance(20)) offset += rng.below(bytes);
    }
  }
  uint64_t addr = (page << 12) + offset;
  return write ? make_write(id, addr, len, size, burst, rng, rng.chance(50)) : make_read(id, addr, len, size, burst);
}

HostTxnPtr bounded_txn(Rng& rng, uint64_t page, const TrafficOptions& options, unsigned max_lines) {
  for (;;) {
    auto txn = random_txn(rng, page, options);
    if (txn->lines().size() <= max_lines) return txn;
  }
}

HostTxnPtr line_read(uint8_t id, uint64_t page, unsigned first_line, unsigned lines) {
  return make_read(id, (page << 12) + 64 * first_line, lines - 1, 6, kIncr);
}

HostTxnPtr line_write(Rng& rng, uint8_t id, uint64_t page, unsigned first_line, unsigned lines) {
  return make_write(id, (page << 12) + 64 * first_line, lines - 1, 6, kIncr, rng, true);
}

void preload_near_range(Bench& bench, uint64_t first_page, unsigned count) {
  for (unsigned i = 0; i < count; i++) bench.preload_near(first_page + i, random_page(bench.rng));
}

std::vector<Page>& corpus_pages() {
  static std::vector<Page> pages;
  if (pages.empty()) {
    CorpusOptions options;
    options.elf_pages = 48;
    options.python_pages = 48;
    options.zero_pages = 2;
    options.random_pages = 4;
    options.repeat_pages = 4;
    pages = build_corpus(options);
  }
  return pages;
}

std::shared_ptr<PageBytes> corpus_page(PageClass kind, unsigned index) {
  unsigned seen = 0;
  for (auto& page : corpus_pages())
    if (page.kind == kind && seen++ == index) return std::make_shared<PageBytes>(page.bytes);
  tb_fail("corpus has no page %u of class %s", index, page_class_name(kind));
}

void print_stats(Bench& bench, const char* name) {
  auto& s = bench.model.stats;
  tb_note("%s: %llu reads and %llu writes done, %llu beats checked (%llu bytes, %llu deferred), %llu poisoned, "
          "%llu DECERR, %llu writes OKAY, %llu failed, near %llu AR %llu AW, far %llu AR %llu AW, %llu cycles, "
          "%llu beats ordered behind a write of the same cycle",
          name, (unsigned long long)bench.host.reads_done, (unsigned long long)bench.host.writes_done,
          (unsigned long long)s.beats_checked, (unsigned long long)s.bytes_checked, (unsigned long long)s.deferred,
          (unsigned long long)s.poisoned, (unsigned long long)s.decerr, (unsigned long long)s.writes_ok,
          (unsigned long long)s.writes_failed, (unsigned long long)bench.near.stats.reads,
          (unsigned long long)bench.near.stats.writes, (unsigned long long)bench.far.stats.reads,
          (unsigned long long)bench.far.stats.writes, (unsigned long long)bench.cycle,
          (unsigned long long)s.same_cycle);
}

// A low watermark above the free frames makes the sweep demote every page it finds cold
void sweep_demoting(Bench& bench, uint32_t low_watermark) {
  bench.enable(true, true);
  bench.apb_write(MTC_LOW_WATERMARK, low_watermark);
  bench.apb_write(MTC_HIGH_WATERMARK, 300);
  bench.apb_write(MTC_SWEEP_INTERVAL, 4);
  bench.apb_write(MTC_BW_BYTES, 0x10000);
  bench.apb_write(MTC_BW_BURST, 0x10000);
}

void fixed_latency(MemModel& memory, unsigned cycles) {
  memory.config.latency_min = memory.config.latency_max = cycles;
  memory.config.ready_percent = 100;
}

void full_speed_host(Bench& bench) {
  bench.host.config.valid_percent = 100;
  bench.host.config.rready_percent = 100;
  bench.host.config.bready_percent = 100;
}

void random_traffic(Bench& bench, const std::vector<uint64_t>& pages, const TrafficOptions& options, unsigned count) {
  for (unsigned i = 0; i < count; i++) {
    bench.host.push(random_txn(bench.rng, pages[bench.rng.below(unsigned(pages.size()))], options));
    if (i % 50 == 49) {
      bench.drain(400000);
      bench.run(bench.rng.below(3000));
    }
  }
  bench.drain(400000);
}

uint64_t median(std::vector<uint64_t> values) {
  std::sort(values.begin(), values.end());
  return values.empty() ? 0 : values[values.size() / 2];
}

uint64_t largest(const std::vector<uint64_t>& values) {
  return values.empty() ? 0 : *std::max_element(values.begin(), values.end());
}

// Test registry of the top-level bench
#pragma once

#include "Vmtc_top.h"
#include "bench.h"

using TestFunction = void (*)(Bench&);

struct TestRegistry {
  static std::map<std::string, TestFunction>& all() {
    static std::map<std::string, TestFunction> tests;
    return tests;
  }
  TestRegistry(const char* name, TestFunction function) { all()[name] = function; }
};

#define TOP_TEST(name)                                   \
  static void test_##name(Bench& bench);                 \
  static TestRegistry register_##name(#name, test_##name); \
  static void test_##name(Bench& bench)

// Traffic helpers shared by the tests
struct TrafficOptions {
  unsigned write_percent = 30;
  unsigned narrow_percent = 30;
  unsigned max_len = 63;
  unsigned ids = 16;
  bool full_lines = false;
};

HostTxnPtr random_txn(Rng& rng, uint64_t page, const TrafficOptions& options);
// Random traffic cut down to bursts of at most max_lines lines. A build with
// fewer line slots than a page has lines never accepts a longer burst.
HostTxnPtr bounded_txn(Rng& rng, uint64_t page, const TrafficOptions& options, unsigned max_lines);
HostTxnPtr line_read(uint8_t id, uint64_t page, unsigned first_line, unsigned lines);
HostTxnPtr line_write(Rng& rng, uint8_t id, uint64_t page, unsigned first_line, unsigned lines);
void preload_near_range(Bench& bench, uint64_t first_page, unsigned count);
std::vector<Page>& corpus_pages();
std::shared_ptr<PageBytes> corpus_page(PageClass kind, unsigned index);
void print_stats(Bench& bench, const char* name);
void sweep_demoting(Bench& bench, uint32_t low_watermark);
void fixed_latency(MemModel& memory, unsigned cycles);
void full_speed_host(Bench& bench);

// Pushes count random transactions, draining and idling a while after every 50 of them
void random_traffic(Bench& bench, const std::vector<uint64_t>& pages, const TrafficOptions& options, unsigned count);
uint64_t median(std::vector<uint64_t> values);
uint64_t largest(const std::vector<uint64_t>& values);

#include "Vmtc_top__Dpi.h"
#include "mtc_regs.h"
#include "tests.h"

namespace {

constexpr unsigned kSourceMeta = 0;
constexpr unsigned kSourceHost = 1;

std::function<void(unsigned valid, unsigned ready)> near_source_hook;

// Near AR requests of the four sources, one sample a cycle, checked against the grant order of the architecture
// document (section Near port sharing)
struct ParkedMetaCheck {
  unsigned last_valid = 0, last_ready = 0;
  bool have_last = false;
  uint64_t parked = 0, met = 0, cut_in = 0;
  uint64_t first_cut_in = 0;

  void sample(unsigned valid, unsigned ready, uint64_t cycle) {
    if (have_last) {
      bool meta_taken = (last_valid & last_ready) >> kSourceMeta & 1;
      bool others_idle = (last_valid & ~(1u << kSourceMeta)) == 0;
      // Metadata was taken with nothing else waiting, so the registered grant now rests on metadata. A host read
      // that was not waiting a cycle ago must not take the channel from that grant.
      if (meta_taken && others_idle) {
        parked++;
        bool meta_again = valid >> kSourceMeta & 1;
        bool host_fresh = valid >> kSourceHost & 1;
        if (meta_again && host_fresh) {
          met++;
          if (ready >> kSourceHost & 1) {
            if (cut_in == 0) first_cut_in = cycle;
            cut_in++;
          }
        }
      }
    }
    last_valid = valid;
    last_ready = ready;
    have_last = true;
  }
};

}  // namespace

void near_source_sample(int ar_valid, int ar_ready) {
  if (near_source_hook) near_source_hook(unsigned(ar_valid), unsigned(ar_ready));
}

// Reads of warm NEAR pages mixed with first reads of cold ZERO pages, so that metadata fills go out back to back
// while host near reads keep arriving after idle cycles
TOP_TEST(arbiter_parked_meta) {
  Layout& l = bench.model.layout;
  l.page_count = 16384;
  l.frame_count = 256;
  bench.clear_table();
  const unsigned warm_pages = 64;
  const uint64_t cold_first = 1024;
  const unsigned cold_pages = unsigned(bench.args.num("cold_pages", 2400));
  preload_near_range(bench, 0, warm_pages);
  for (unsigned i = 0; i < cold_pages; i++) bench.preload_zero(cold_first + 4 * i);
  bench.near.config.latency_min = 20;
  bench.near.config.latency_max = 40;
  bench.near.config.ready_percent = 100;
  bench.start();
  bench.host.config.valid_percent = 100;
  bench.host.config.rready_percent = 100;

  // Warm the metadata of the NEAR pages
  for (unsigned page = 0; page < warm_pages; page++) bench.host.push(line_read(uint8_t(page & 15), page, 0, 1));
  bench.drain();

  ParkedMetaCheck check;
  near_source_hook = [&](unsigned valid, unsigned ready) { check.sample(valid, ready, bench.cycle); };

  unsigned cold = 0;
  while (cold < cold_pages) {
    unsigned run = 1 + bench.rng.below(4);
    for (unsigned i = 0; i < run && cold < cold_pages; i++, cold++)
      bench.host.push(line_read(uint8_t(bench.rng.below(16)), cold_first + 4 * cold, bench.rng.below(64), 1));
    unsigned warm = bench.rng.below(3);
    for (unsigned i = 0; i < warm; i++)
      bench.host.push(line_read(uint8_t(bench.rng.below(16)), bench.rng.below(warm_pages), bench.rng.below(64), 1));
    bench.run(bench.rng.below(6));
  }
  bench.drain(400000);
  near_source_hook = nullptr;

  tb_note("arbiter_parked_meta: %llu grants parked on metadata, %llu met a fresh host read with metadata asking "
          "again, %llu of those went to the host (first in cycle %llu)",
          (unsigned long long)check.parked, (unsigned long long)check.met, (unsigned long long)check.cut_in,
          (unsigned long long)check.first_cut_in);
  TB_CHECK(check.met > 0, "no fresh host read met a grant parked on metadata, so the case was not reached");
  TB_CHECK(check.cut_in == 0,
           "a fresh host read took the near AR channel from a grant parked on metadata %llu times (first in cycle "
           "%llu), while metadata asked again in the same cycle",
           (unsigned long long)check.cut_in, (unsigned long long)check.first_cut_in);
  print_stats(bench, "arbiter_parked_meta");
  bench.audit();
}

#include "tests.h"

// A read, write or second write of one line issued 0 to 95 cycles after the first access to it, so that the
// hazard clears before, in and after the cycle the second transaction is accepted
TOP_TEST(hazard_release_delays) {
  Layout& l = bench.model.layout;
  l.page_count = 256;
  l.frame_count = 128;
  bench.clear_table();
  const unsigned pages = 96;
  preload_near_range(bench, 0, pages);
  bench.near.config.latency_min = bench.near.config.latency_max = unsigned(bench.args.num("near_latency", 40));
  bench.near.config.ready_percent = 100;
  bench.start();
  full_speed_host(bench);

  // Warm the metadata so that both lookups hit
  for (unsigned page = 0; page < pages; page++) bench.host.push(line_read(uint8_t(page & 15), page, 63, 1));
  bench.drain();

  unsigned pairs = 0;
  for (unsigned kind = 0; kind < 3; kind++) {
    for (unsigned delay = 0; delay < pages; delay++) {
      uint64_t page = delay;
      unsigned line = (delay * 7 + kind * 13) % 63;
      HostTxnPtr first = kind == 1 ? line_read(1, page, line, 1) : line_write(bench.rng, 1, page, line, 1);
      HostTxnPtr second = kind == 0 ? line_read(2, page, line, 1) : line_write(bench.rng, 2, page, line, 1);
      bench.host.push(first);
      bench.run(delay);
      bench.host.push(second);
      bench.drain();
      TB_CHECK(first->done && second->done, "pair %u of kind %u did not finish", delay, kind);
      pairs++;
    }
  }
  tb_note("hazard_release_delays: %u pairs of write-read, read-write and write-write on one line", pairs);
  bench.audit();
  print_stats(bench, "hazard_release_delays");
}

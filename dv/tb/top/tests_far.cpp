#include <lz4.h>
#include <zlib.h>

#include <algorithm>
#include <set>

#include "mtc_regs.h"
#include "races.h"

namespace {

constexpr unsigned kBackgroundBit = 4;
constexpr uint64_t kStreamBound = 1200;

// Far pages from ELF and Python sources, some with the HC compressor
std::vector<PreloadedFar> preload_far_mix(Bench& bench, uint64_t first_page, unsigned per_class, bool with_hc) {
  std::vector<PreloadedFar> loaded;
  uint64_t page = first_page;
  for (PageClass kind : {PageClass::Elf, PageClass::Python}) {
    auto contents = compressible_of_class(kind, per_class);
    for (unsigned i = 0; i < per_class; i++) loaded.push_back(bench.preload_far(page++, contents[i], with_hc && i % 2));
  }
  return loaded;
}

uint64_t last_beat_addr(const PreloadedFar& far) {
  return uint64_t(far.sector) * kSectorBytes + ((far.stream.size() + 31) / 32 - 1) * 32;
}

// Counts far stream reads that start at a preloaded page's first sector
struct StreamReads {
  std::map<uint64_t, unsigned> by_page;
  std::map<uint64_t, uint64_t> page_of_sector;
  void attach(Bench& bench, const std::vector<PreloadedFar>& loaded) {
    for (auto& far : loaded) page_of_sector[far.sector] = far.page;
    bench.far.on_ar = [this](uint8_t, uint64_t addr, unsigned) {
      if (addr % kSectorBytes) return;
      auto found = page_of_sector.find(addr / kSectorBytes);
      if (found != page_of_sector.end()) by_page[found->second]++;
    };
  }
};

}  // namespace

// Reads of FAR pages: the first promotes, later ones hit the new frame
TOP_TEST(far_read) {
  bench.clear_table();
  preload_near_range(bench, 0, 4);
  auto loaded = preload_far_mix(bench, 64, 8, true);
  bench.start();
  StreamReads streams;
  streams.attach(bench, loaded);
  for (auto& far : loaded) {
    unsigned line = bench.rng.below(60);
    bench.host.push(line_read(uint8_t(far.page), far.page, line, 1 + bench.rng.below(4)));
  }
  bench.drain();
  for (auto& far : loaded) bench.host.push(line_read(uint8_t(far.page), far.page, 0, 64));
  TrafficOptions options;
  options.write_percent = 0;
  for (unsigned i = 0; i < 200; i++) bench.host.push(random_txn(bench.rng, loaded[bench.rng.below(16)].page, options));
  bench.drain();
  for (auto& far : loaded)
    TB_CHECK(streams.by_page[far.page] == 1, "page %#llx stream read %u times", (unsigned long long)far.page,
             streams.by_page[far.page]);
  auto counters = bench.read_counters();
  tb_note("far_read: %zu FAR pages, PROMOTION %u, SERVE %u", loaded.size(), counters[MTC_CNT_PROMOTION],
          counters[MTC_CNT_SERVE]);
  TB_CHECK(counters[MTC_CNT_PROMOTION] == loaded.size(), "PROMOTION counter %u", counters[MTC_CNT_PROMOTION]);
  print_stats(bench, "far_read");
  bench.audit();
}

// Writes to FAR pages bring them near and merge with the decoded data
TOP_TEST(far_write) {
  bench.clear_table();
  preload_near_range(bench, 0, 4);
  auto loaded = preload_far_mix(bench, 64, 8, false);
  bench.start();
  for (auto& far : loaded) {
    if (far.page % 2)
      bench.host.push(make_write(uint8_t(far.page), (far.page << 12) + 64 * 10 + 3, 20, 0, kIncr, bench.rng, false));
    else
      bench.host.push(line_write(bench.rng, uint8_t(far.page), far.page, 40, 3));
  }
  bench.drain();
  for (auto& far : loaded) bench.host.push(line_read(uint8_t(far.page), far.page, 0, 64));
  bench.drain();
  auto counters = bench.read_counters();
  tb_note("far_write: PROMOTION %u", counters[MTC_CNT_PROMOTION]);
  TB_CHECK(counters[MTC_CNT_PROMOTION] == loaded.size(), "PROMOTION counter %u", counters[MTC_CNT_PROMOTION]);
  print_stats(bench, "far_write");
  bench.audit();
}

// Two reads of one FAR page start one job
TOP_TEST(far_two_reads) {
  bench.clear_table();
  preload_near_range(bench, 0, 4);
  auto loaded = preload_far_mix(bench, 64, 8, false);
  bench.start();
  bench.host.config.valid_percent = 100;
  StreamReads streams;
  streams.attach(bench, loaded);
  for (auto& far : loaded) {
    bench.host.push(line_read(1, far.page, 3, 2));
    bench.host.push(line_read(2, far.page, 50, 14));
    bench.drain();
  }
  for (auto& far : loaded)
    TB_CHECK(streams.by_page[far.page] == 1, "page %#llx stream read %u times", (unsigned long long)far.page,
             streams.by_page[far.page]);
  print_stats(bench, "far_two_reads");
  bench.audit();
}

// With no free frame, reads are served and the page stays FAR; a write gives up with CAPACITY
TOP_TEST(far_serve) {
  bench.model.layout.frame_count = 8;
  bench.clear_table();
  preload_near_range(bench, 0, 8);
  auto loaded = preload_far_mix(bench, 64, 4, false);
  bench.start();
  bench.apb_write(MTC_WRITE_WAIT_TIMEOUT, 3000);
  TB_CHECK(bench.apb_read(MTC_FREE_FRAMES) == 0, "FREE_FRAMES %u with every frame preloaded",
           bench.apb_read(MTC_FREE_FRAMES));
  for (auto& far : loaded) bench.host.push(line_read(uint8_t(far.page), far.page, 0, 64));
  bench.drain();
  for (auto& far : loaded) bench.host.push(line_read(uint8_t(far.page), far.page, 17, 2));
  bench.drain();

  auto& info = bench.model.page(loaded[0].page);
  info.may_error = true;
  info.quarantine_on_error = false;
  auto write = line_write(bench.rng, 9, loaded[0].page, 0, 1);
  bench.host.push(write);
  bench.drain(100000);
  auto counters = bench.read_counters();
  auto log = bench.pop_log();
  tb_note("far_serve: SERVE %u, PROMOTION %u, write to FAR page answered %u, CAPACITY %u",
          counters[MTC_CNT_SERVE], counters[MTC_CNT_PROMOTION], write->bresp, counters[MTC_CNT_CAPACITY]);
  TB_CHECK(counters[MTC_CNT_SERVE] == 2 * loaded.size(), "SERVE counter %u, expected %zu", counters[MTC_CNT_SERVE],
           2 * loaded.size());
  TB_CHECK(counters[MTC_CNT_PROMOTION] == 0, "PROMOTION counter %u without free frames", counters[MTC_CNT_PROMOTION]);
  TB_CHECK(write->bresp == kSlverr && counters[MTC_CNT_CAPACITY] == 1, "write without a frame did not fail with CAPACITY");
  TB_CHECK(!log.empty() && log[0].code == MTC_ERR_CAPACITY, "CAPACITY not logged");
  info.may_error = false;
  print_stats(bench, "far_serve");
  bench.audit();
}

// Far SLVERR on the last beat of a stream poisons the read and quarantines the page
TOP_TEST(far_slverr_last) {
  bench.clear_table();
  preload_near_range(bench, 0, 4);
  auto loaded = preload_far_mix(bench, 64, 4, false);
  std::set<uint64_t> bad;
  for (size_t i = 0; i < loaded.size(); i += 2) {
    MemFault fault;
    fault.low = last_beat_addr(loaded[i]);
    fault.high = fault.low + 32;
    bench.far.faults.push_back(fault);
    bench.model.page(loaded[i].page).quarantined_since = 0;
    bad.insert(loaded[i].page);
  }
  bench.near.config.latency_min = 1;  // frame writes race the failing stream
  bench.start();
  for (auto& far : loaded) bench.host.push(line_read(uint8_t(far.page), far.page, 60, 4));
  bench.drain();
  for (auto& far : loaded) {
    bench.host.push(line_read(uint8_t(far.page), far.page, 0, 64));
    bench.host.push(line_write(bench.rng, uint8_t(far.page), far.page, 9, 1));
  }
  bench.drain();
  auto counters = bench.read_counters();
  auto log = bench.pop_log();
  tb_note("far_slverr_last: FAR_SLVERR %u, %zu log entries", counters[MTC_CNT_FAR_SLVERR], log.size());
  TB_CHECK(counters[MTC_CNT_FAR_SLVERR] == bad.size(), "FAR_SLVERR counter %u, expected %zu",
           counters[MTC_CNT_FAR_SLVERR], bad.size());
  std::set<uint64_t> logged;
  for (auto& entry : log)
    if (entry.code == MTC_ERR_FAR_SLVERR) logged.insert(entry.page);
  TB_CHECK(logged == bad, "FAR_SLVERR log entries do not match the failing pages");
  TB_CHECK(bench.apb_read(MTC_IRQ_STATUS) & MTC_IRQ_FAR_SLVERR, "FAR_SLVERR interrupt status not raised");
  print_stats(bench, "far_slverr_last");
  bench.audit();
}

// Bit flips in far read data fail the CRC: poison, log, quarantine, then release
TOP_TEST(far_bitflip) {
  bench.clear_table();
  preload_near_range(bench, 0, 4);
  auto loaded = preload_far_mix(bench, 64, 4, false);
  std::set<uint64_t> bad;
  for (size_t i = 1; i < loaded.size(); i += 2) {
    MemFault fault;
    fault.kind = MemFault::kFlip;
    fault.low = uint64_t(loaded[i].sector) * kSectorBytes + 32 * bench.rng.below(unsigned(loaded[i].stream.size() / 32));
    fault.high = fault.low + 32;
    fault.flip_bit = bench.rng.below(256);
    bench.far.faults.push_back(fault);
    bench.model.page(loaded[i].page).quarantined_since = 0;
    bad.insert(loaded[i].page);
  }
  bench.start();
  for (auto& far : loaded) bench.host.push(line_read(uint8_t(far.page), far.page, 0, 64));
  bench.drain();
  auto counters = bench.read_counters();
  auto log = bench.pop_log();
  // A flip can break the format before the CRC is complete, so either code is right
  std::set<uint64_t> logged;
  for (auto& entry : log) {
    bool format = entry.code >= MTC_ERR_FMT_ZERO_OFFSET && entry.code <= MTC_ERR_FMT_SHORT;
    if ((entry.code == MTC_ERR_CRC || format) && entry.quarantined) logged.insert(entry.page);
  }
  unsigned caught = counters[MTC_CNT_CRC] + counters[MTC_CNT_FMT];
  tb_note("far_bitflip: CRC counter %u, FMT counter %u, %zu pages logged", counters[MTC_CNT_CRC], counters[MTC_CNT_FMT],
          logged.size());
  TB_CHECK(caught == bad.size(), "CRC and FMT counters add to %u, expected %zu", caught, bad.size());
  TB_CHECK(logged == bad, "CRC and format log entries do not match the corrupted pages");

  for (uint64_t page : bad) {
    TB_CHECK(!(bench.command(MTC_OP_RELEASE, page) & MTC_CMD_STATUS_ERROR), "RELEASE failed");
    bench.model.release(page, bench.cycle);
    bench.host.push(line_read(3, page, 0, 64));
    bench.host.push(line_write(bench.rng, 4, page, 7, 2));
    bench.host.push(line_read(5, page, 0, 64));
  }
  bench.drain();
  print_stats(bench, "far_bitflip");
  bench.audit();
}

// A read of a ZERO page line waits behind a write to it while every lock is held by far jobs
TOP_TEST(zero_lock_full) {
  bench.clear_table();
  preload_near_range(bench, 0, 4);
  auto loaded = preload_far_mix(bench, 64, 2, false);
  const uint64_t zero_page = 200;
  bench.preload_zero(zero_page);
  bench.far.config.latency_min = bench.far.config.latency_max = 1500;
  bench.start();
  bench.host.config.valid_percent = 100;
  std::vector<HostTxnPtr> far_reads;
  for (auto& far : loaded) {
    far_reads.push_back(line_read(uint8_t(far.page), far.page, 0, 1));
    bench.host.push(far_reads.back());
  }
  bench.run(300);
  auto write = line_write(bench.rng, 30, zero_page, 0, 1);
  auto read = line_read(31, zero_page, 0, 1);
  bench.host.push(write);
  bench.run(2);
  bench.host.push(read);
  bench.drain(100000);
  uint64_t first_far_done = ~0ULL;
  for (auto& txn : far_reads) first_far_done = std::min(first_far_done, txn->done_cycle);
  tb_note("zero_lock_full: first far read done at %llu, write B at %llu, read done at %llu",
          (unsigned long long)first_far_done, (unsigned long long)write->done_cycle,
          (unsigned long long)read->done_cycle);
  TB_CHECK(write->bresp == kOkay, "write to the ZERO page answered %u", write->bresp);
  TB_CHECK(read->accept_cycle > write->accept_cycle, "the read was accepted before the write");
  TB_CHECK(write->done_cycle > first_far_done, "the write finished before any lock was free");
  print_stats(bench, "zero_lock_full");
  bench.audit();
}

// Near SLVERR on a zero fill and on a promotion's frame writes: the job fails, the frame is retired
TOP_TEST(near_job_slverr) {
  bench.clear_table();
  preload_near_range(bench, 0, 4);
  auto loaded = preload_far_mix(bench, 64, 1, false);
  const uint64_t zero_page = 300;
  bench.preload_zero(zero_page);
  const Layout& l = bench.model.layout;

  // The allocator starts at the bump pointer, so the next frames are known
  uint32_t first_free = bench.frames_used;
  for (uint32_t frame : {first_free, first_free + 1}) {
    MemFault fault;
    fault.on_read = false;
    fault.on_write = true;
    fault.low = l.frame_addr(frame);
    fault.high = fault.low + 4096;
    bench.near.faults.push_back(fault);
  }
  bench.start();

  // The failed zero fill quarantines the page with no location
  bench.model.zero_fill_may_fail(zero_page);
  auto failed_write = line_write(bench.rng, 1, zero_page, 4, 1);
  bench.host.push(failed_write);
  bench.drain(100000);
  TB_CHECK(failed_write->bresp == kSlverr, "write to a ZERO page whose zero fill failed answered %u",
           failed_write->bresp);
  auto refused_write = line_write(bench.rng, 2, zero_page, 4, 1);
  auto refused_read = line_read(3, zero_page, 0, 8);
  bench.host.push(refused_write);
  bench.host.push(refused_read);
  bench.drain(100000);
  TB_CHECK(refused_write->bresp == kSlverr && refused_read->poisoned_beats() == 8,
           "page of a failed zero fill still usable: write %u, %u of 8 beats poisoned", refused_write->bresp,
           refused_read->poisoned_beats());

  // The promotion fails on its frame writes, but the forwarded lines are good and the page stays FAR
  auto first_read = line_read(4, loaded[0].page, 0, 64);
  bench.host.push(first_read);
  bench.drain(100000);
  TB_CHECK(first_read->poisoned_beats() == 0, "a failed promotion poisoned %u lines", first_read->poisoned_beats());
  auto counters = bench.read_counters();
  auto log = bench.pop_log();
  unsigned zero_quarantined = 0, near_errors = 0, retired = 0;
  for (auto& entry : log) {
    near_errors += entry.code == MTC_ERR_NEAR_SLVERR;
    retired += entry.code == MTC_ERR_RETIRED;
    zero_quarantined += entry.code == MTC_ERR_NEAR_SLVERR && entry.page == zero_page && entry.quarantined;
    tb_note("near_job_slverr: log code %u source %u page %#llx quarantined %d", entry.code, entry.source,
            (unsigned long long)entry.page, entry.quarantined);
  }
  tb_note("near_job_slverr: %u NEAR_SLVERR and %u RETIRED log entries, counters NEAR_SLVERR %u RETIRED %u",
          near_errors, retired, counters[MTC_CNT_NEAR_SLVERR], counters[MTC_CNT_RETIRED]);
  TB_CHECK(near_errors >= 2 && retired >= 2, "both failed jobs must be logged and their frames retired");
  TB_CHECK(zero_quarantined == 1, "the failed zero fill was not logged as quarantining its page");

  // Release frees nothing, because the retired frame is not in the entry
  uint32_t free_before = bench.apb_read(MTC_FREE_FRAMES);
  TB_CHECK(!(bench.command(MTC_OP_RELEASE, zero_page) & MTC_CMD_STATUS_ERROR), "RELEASE failed");
  bench.model.release(zero_page, bench.cycle);
  bench.run(500);
  uint32_t free_after = bench.apb_read(MTC_FREE_FRAMES);
  TB_CHECK(free_after == free_before, "FREE_FRAMES went from %u to %u on the release of a page with no location",
           free_before, free_after);

  // Both jobs succeed on the next frames
  bench.host.push(line_write(bench.rng, 2, zero_page, 4, 1));
  bench.host.push(line_read(3, zero_page, 0, 64));
  bench.drain(100000);
  bench.host.push(line_read(5, loaded[0].page, 0, 64));
  bench.host.push(line_read(6, loaded[1].page, 0, 64));
  bench.drain(100000);
  counters = bench.read_counters();
  tb_note("near_job_slverr: PROMOTION %u after the failed jobs", counters[MTC_CNT_PROMOTION]);
  TB_CHECK(counters[MTC_CNT_PROMOTION] == 2, "PROMOTION %u, expected 2", counters[MTC_CNT_PROMOTION]);
  print_stats(bench, "near_job_slverr");
  bench.audit();
}

// Promotions keep their share of the near write channel under a stream of host writes
TOP_TEST(promote_under_writes) {
  bench.clear_table();
  preload_near_range(bench, 0, 32);
  auto loaded = preload_far_mix(bench, 64, 4, false);
  bench.start();
  bench.host.config.valid_percent = 100;
  bench.host.config.bready_percent = 100;
  std::vector<HostTxnPtr> far_reads;
  for (unsigned round = 0; round < 240; round++) {
    bench.host.push(line_write(bench.rng, uint8_t(round % 16), round % 32, 0, 64));
    if (round % 30 == 10) {
      far_reads.push_back(line_read(100, loaded[far_reads.size()].page, 0, 64));
      bench.host.push(far_reads.back());
    }
  }
  bench.drain(400000);
  uint64_t worst = 0;
  for (auto& read : far_reads) worst = std::max(worst, read->done_cycle - read->accept_cycle);
  auto counters = bench.read_counters();
  tb_note("promote_under_writes: %zu far pages read under 240 full-page writes, worst AR to last beat %llu cycles, "
          "PROMOTION %u JOB_TIMEOUT %u",
          far_reads.size(), (unsigned long long)worst, counters[MTC_CNT_PROMOTION], counters[MTC_CNT_JOB_TIMEOUT]);
  TB_CHECK(counters[MTC_CNT_JOB_TIMEOUT] == 0, "a promotion timed out under host writes");
  TB_CHECK(counters[MTC_CNT_PROMOTION] == far_reads.size(), "PROMOTION %u, expected %zu", counters[MTC_CNT_PROMOTION],
           far_reads.size());
  print_stats(bench, "promote_under_writes");
  bench.audit();
}

// Full-line host writes saturate the near AW channel while background promotions decode, and demand
// reads of other FAR pages arrive in the middle of those decodes
TOP_TEST(bg_promote_under_writes) {
  Layout& l = bench.model.layout;
  l.page_count = 512;
  l.frame_count = 192;
  bench.clear_table();
  preload_near_range(bench, 0, 32);
  auto contents = compressible_corpus(54);
  std::map<uint64_t, uint64_t> page_of_sector;
  std::set<uint64_t> background_pages, demand_pages;
  for (unsigned i = 0; i < 48; i++) {
    auto loaded = bench.preload_far(100 + i, contents[i], i % 3 == 2);
    mark_referenced(bench, loaded.page);
    page_of_sector[loaded.sector] = loaded.page;
    background_pages.insert(loaded.page);
  }
  std::vector<uint64_t> demands;
  for (unsigned i = 0; i < 6; i++) {
    auto loaded = bench.preload_far(200 + i, contents[48 + i]);
    page_of_sector[loaded.sector] = loaded.page;
    demand_pages.insert(loaded.page);
    demands.push_back(loaded.page);
  }
  // A short near latency lets 32 single-line writes keep the near AW channel busy every cycle
  bench.near.config.latency_min = bench.near.config.latency_max = 16;
  bench.near.config.ready_percent = 100;
  bench.start();
  full_speed_host(bench);

  // Background streams from their first far AR to the AW of their last frame line
  struct Stream {
    uint64_t page, start, end = 0;
  };
  std::vector<Stream> streams;
  int running[4] = {-1, -1, -1, -1};
  unsigned wrong_bit = 0;
  PortMonitor ports;
  ports.on_burst = [&](const PortBurst& burst) {
    if (burst.far && !burst.write) {
      auto found = page_of_sector.find(burst.addr / kSectorBytes);
      if (found == page_of_sector.end()) return;
      bool background = background_pages.count(found->second) != 0;
      if (bool(burst.id & kBackgroundBit) != background) wrong_bit++;
      if (burst.addr % kSectorBytes) return;
      running[burst.slot()] = background ? int(streams.size()) : -1;
      if (background) streams.push_back(Stream{found->second, burst.cycle});
    } else if (burst.frame_write() && burst.background() && (burst.addr % 4096) + burst.bytes == 4096) {
      int index = running[burst.slot()];
      if (index >= 0 && !streams[size_t(index)].end) streams[size_t(index)].end = burst.cycle;
      running[burst.slot()] = -1;
    }
  };
  ports.attach(bench);
  uint64_t storm_cycles = 0, aw_busy = 0;
  auto sample_ports = bench.on_cycle;
  bench.on_cycle = [&] {
    sample_ports();
    if (!bench.host.idle()) {
      storm_cycles++;
      aw_busy += bench.top->near_awvalid_o;
    }
  };
  auto decoding = [&] {
    for (int index : running)
      if (index >= 0) return true;
    return false;
  };

  set_policy(bench, 0, 0, 100, 0x100000, 0x100000);
  bench.enable(true, true);

  unsigned round = 0, overlapped = 0;
  std::vector<uint64_t> latencies;
  std::vector<HostTxnPtr> demand_reads;
  for (uint64_t page : demands) {
    for (unsigned i = 0; i < 1500; i++, round++)
      bench.host.push(line_write(bench.rng, uint8_t(round % 16), round % 32, bench.rng.below(64), 1));
    bench.run_until(decoding, 20000, "a background promotion to start its stream");
    bench.run(bench.rng.range(60, 250));
    overlapped += decoding();
    auto read = line_read(uint8_t(64 + page % 64), page, 0, 64);
    demand_reads.push_back(read);
    bench.host.push(read);
    bench.run_until([&] { return read->done; }, 40000, "the demand read of a FAR page");
    latencies.push_back(read->done_cycle - read->accept_cycle);
  }
  bench.drain(400000);
  // A preempted promotion leaves its page FAR, so it may come back on a later turn or not at all
  const size_t expected = background_pages.size() + demands.size();
  uint64_t start = bench.cycle;
  while (read_counter(bench, MTC_CNT_PROMOTION) + read_counter(bench, MTC_CNT_PREEMPT) < expected &&
         bench.cycle - start < 60000)
    bench.run(500);
  quiesce(bench);

  std::vector<uint64_t> stream_times;
  unsigned unfinished = 0;
  for (auto& stream : streams) {
    if (!stream.end) {
      unfinished++;
      continue;
    }
    stream_times.push_back(stream.end - stream.start);
  }
  auto counters = bench.read_counters();
  std::string demand_text;
  for (uint64_t latency : latencies) demand_text += " " + std::to_string(latency);
  tb_note("bg_promote_under_writes: %u single-line host writes, near AWVALID high in %.1f%% of the cycles with host "
          "traffic, demand reads AR to last beat:%s (%u of %zu issued while a background stream was running)",
          round, 100.0 * double(aw_busy) / double(std::max<uint64_t>(storm_cycles, 1)), demand_text.c_str(),
          overlapped, demands.size());
  tb_note("bg_promote_under_writes: %zu background streams ended, far AR to last frame line median %llu max %llu, "
          "%u abandoned, PROMOTION %u PREEMPT %u JOB_TIMEOUT %u",
          stream_times.size(), (unsigned long long)median(stream_times), (unsigned long long)largest(stream_times),
          unfinished, counters[MTC_CNT_PROMOTION], counters[MTC_CNT_PREEMPT], counters[MTC_CNT_JOB_TIMEOUT]);
  TB_CHECK(overlapped > 0, "no demand read met a running background stream, so the case was not reached");
  TB_CHECK(wrong_bit == 0, "%u far reads carry the wrong background bit for their job", wrong_bit);
  for (size_t i = 0; i < latencies.size(); i++)
    TB_CHECK(latencies[i] <= kStreamBound, "demand read of page %llu took %llu cycles from AR, bound %llu",
             (unsigned long long)demand_reads[i]->page(), (unsigned long long)latencies[i],
             (unsigned long long)kStreamBound);
  for (auto& stream : streams)
    TB_CHECK(!stream.end || stream.end - stream.start <= kStreamBound,
             "background stream of page %llu took %llu cycles from its far AR to its last frame line, bound %llu",
             (unsigned long long)stream.page, (unsigned long long)(stream.end - stream.start),
             (unsigned long long)kStreamBound);
  TB_CHECK(!stream_times.empty(), "no background stream ended");
  TB_CHECK(counters[MTC_CNT_JOB_TIMEOUT] == 0, "JOB_TIMEOUT %u", counters[MTC_CNT_JOB_TIMEOUT]);
  TB_CHECK(counters[MTC_CNT_PROMOTION] >= demands.size() && counters[MTC_CNT_PROMOTION] <= expected &&
               counters[MTC_CNT_PROMOTION] + counters[MTC_CNT_PREEMPT] >= expected,
           "PROMOTION %u PREEMPT %u for %zu pages", counters[MTC_CNT_PROMOTION], counters[MTC_CNT_PREEMPT], expected);
  expect_clean_log(bench, "bg_promote_under_writes");
  bench.on_cycle = nullptr;
  print_stats(bench, "bg_promote_under_writes");
  bench.audit();
}

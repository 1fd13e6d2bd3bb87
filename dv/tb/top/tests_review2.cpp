#include <lz4.h>

#include <algorithm>
#include <set>

#include "Vmtc_top.h"
#include "mtc_regs.h"
#include "races.h"

namespace {

constexpr unsigned kSourceMigrate = 3;
constexpr unsigned kBackgroundBit = 4;
constexpr unsigned kCacheSets = 1024;
constexpr uint32_t kAdmitBytes = 7680;
constexpr uint64_t kStreamBound = 1200;

std::vector<std::shared_ptr<PageBytes>> far_contents(unsigned count) {
  std::vector<std::shared_ptr<PageBytes>> pages;
  for (auto& page : corpus_pages()) {
    if (page.kind != PageClass::Elf && page.kind != PageClass::Python) continue;
    auto bytes = std::make_shared<PageBytes>(page.bytes);
    int length = lz4_length(*bytes);
    if (length > 0 && length <= int(kStreamMax)) pages.push_back(bytes);
  }
  TB_CHECK(!pages.empty(), "corpus has no compressible page");
  std::vector<std::shared_ptr<PageBytes>> picked;
  for (unsigned i = 0; i < count; i++) picked.push_back(pages[i % pages.size()]);
  return picked;
}

void expect_log_codes(Bench& bench, const char* name, const std::set<unsigned>& allowed, unsigned* matching = nullptr) {
  auto log = bench.pop_log();
  unsigned hits = 0;
  for (auto& entry : log) {
    tb_note("%s: log code %u source %u page %#llx syndrome %#x", name, entry.code, entry.source,
            (unsigned long long)entry.page, entry.syndrome);
    TB_CHECK(allowed.count(entry.code), "%s: unexpected log code %u for page %#llx", name, entry.code,
             (unsigned long long)entry.page);
    hits++;
  }
  if (matching) *matching = hits;
}

// Background bursts at the memory ports, seen in the cycle their VALID is first asserted
struct BackgroundWatch {
  uint64_t bursts = 0;
  uint64_t far_reads = 0;
  uint64_t last_cycle = 0;
  bool pending[4] = {};
  std::function<void(uint64_t addr)> on_far_read;

  void channel(Bench& bench, unsigned index, bool valid, bool ready, bool background, uint64_t addr) {
    if (valid && !pending[index] && background) {
      bursts++;
      last_cycle = bench.cycle;
      if (index == 2) {
        far_reads++;
        if (on_far_read) on_far_read(addr);
      }
    }
    pending[index] = valid && !ready;
  }

  void attach(Bench& bench) {
    bench.on_cycle = [this, &bench] {
      Vmtc_top* t = bench.top;
      auto near_background = [](unsigned id) { return (id >> 6) == kSourceMigrate && (id & kBackgroundBit); };
      channel(bench, 0, t->near_arvalid_o, t->near_arready_i, near_background(t->near_arid_o), t->near_araddr_o);
      channel(bench, 1, t->near_awvalid_o, t->near_awready_i, near_background(t->near_awid_o), t->near_awaddr_o);
      channel(bench, 2, t->far_arvalid_o, t->far_arready_i, t->far_arid_o & kBackgroundBit, t->far_araddr_o);
      channel(bench, 3, t->far_awvalid_o, t->far_awready_i, t->far_awid_o & kBackgroundBit, t->far_awaddr_o);
    };
  }
};

// With BW_BURST and BW_BYTES both at one admission, the sweep can start a job only when no reservation is open.
// A reservation that was never given back therefore stops every background job for good.
void expect_admission(Bench& bench, BackgroundWatch& watch, const char* after) {
  const Layout& l = bench.model.layout;
  quiesce(bench);
  set_policy(bench, uint32_t(l.frame_count + 1), uint32_t(l.frame_count + 1), 0, kAdmitBytes, kAdmitBytes);
  uint64_t bursts = watch.bursts;
  uint64_t start = bench.cycle;
  bench.enable(true, true);
  while (watch.bursts == bursts) {
    TB_CHECK(bench.cycle - start < 20000, "no background burst within 20,000 cycles of BW_BYTES = BW_BURST = 7,680 "
             "after %s, so a reservation was not given back",
             after);
    bench.run(50);
  }
  tb_note("reservation check after %s: first background burst %llu cycles after the sweep was enabled", after,
          (unsigned long long)(watch.last_cycle - start));
  quiesce(bench);
}

// LZ4 block from (literals, offset, match length) triples, the last one literals only
struct Piece {
  std::vector<uint8_t> literals;
  unsigned offset = 0;
  unsigned match = 0;
};

std::vector<uint8_t> encode_block(const std::vector<Piece>& pieces) {
  std::vector<uint8_t> out;
  auto put_length = [&](unsigned rest) {
    while (rest >= 255) {
      out.push_back(255);
      rest -= 255;
    }
    out.push_back(uint8_t(rest));
  };
  for (auto& piece : pieces) {
    unsigned literals = unsigned(piece.literals.size());
    unsigned match_code = piece.match ? piece.match - 4 : 0;
    out.push_back(uint8_t((std::min(literals, 15u) << 4) | std::min(match_code, 15u)));
    if (literals >= 15) put_length(literals - 15);
    out.insert(out.end(), piece.literals.begin(), piece.literals.end());
    if (!piece.match) break;
    out.push_back(uint8_t(piece.offset));
    out.push_back(uint8_t(piece.offset >> 8));
    if (match_code >= 15) put_length(match_code - 15);
  }
  return out;
}

std::vector<uint8_t> random_bytes(Rng& rng, unsigned count) {
  std::vector<uint8_t> bytes(count);
  for (auto& byte : bytes) byte = uint8_t(rng.next());
  return bytes;
}

// Bytes liblz4 decodes before it stops, in whole lines
unsigned good_prefix(const std::vector<uint8_t>& stream, PageBytes& prefix) {
  prefix.fill(0xa5);
  unsigned good = 0;
  for (unsigned target = 64; target <= 4096; target += 64) {
    PageBytes partial{};
    int got = LZ4_decompress_safe_partial(reinterpret_cast<const char*>(stream.data()),
                                          reinterpret_cast<char*>(partial.data()), int(stream.size()), int(target),
                                          4096);
    if (got < int(target)) break;
    memcpy(prefix.data(), partial.data(), target);
    good = target;
  }
  return good;
}

}  // namespace

// R4-1: reads, writes, fills and evictions of one cache set in consecutive cycles, then the flags in the table
TOP_TEST(flags_same_set) {
  Layout& l = bench.model.layout;
  l.page_count = 8 * kCacheSets;
  bench.clear_table();
  preload_near_range(bench, 0, 2);

  // Eight pages in each of two neighbouring sets, twice the ways of a set
  struct Tracked {
    uint64_t page;
    bool near, incompressible, referenced;
    bool written = false, accessed = false;
  };
  std::vector<Tracked> pages;
  for (uint64_t set : {3, 4})
    for (uint64_t k = 0; k < 8; k++) {
      Tracked tracked{set + kCacheSets * k, k != 7, bench.rng.chance(50), bench.rng.chance(50)};
      if (tracked.near) {
        bench.preload_near(tracked.page, random_page(bench.rng));
        EntryFields fields = unpack_fields(bench.read_raw_entry(tracked.page));
        fields.incompressible = tracked.incompressible;
        fields.referenced = tracked.referenced;
        bench.write_entry(tracked.page, fields);
      } else {
        bench.preload_zero(tracked.page);
        tracked.incompressible = tracked.referenced = false;
      }
      pages.push_back(tracked);
    }
  bench.near.config.latency_min = 2;
  bench.near.config.latency_max = 14;
  bench.near.config.ready_percent = 100;
  bench.start();
  bench.host.config.valid_percent = 100;
  bench.host.config.rready_percent = 100;
  bench.host.config.bready_percent = 100;

  auto check_table = [&](const char* when) {
    uint32_t status = bench.command(MTC_OP_FLUSH);
    TB_CHECK(!(status & MTC_CMD_STATUS_ERROR), "FLUSH ended with an error (CMD_STATUS %#x)", status);
    unsigned set_bits = 0;
    for (auto& tracked : pages) {
      SecdedResult decoded = secded_decode(bench.read_raw_entry(tracked.page));
      TB_CHECK(decoded.kind == SecdedResult::kClean, "%s: page %#llx entry has syndrome %#x", when,
               (unsigned long long)tracked.page, decoded.syndrome);
      EntryFields f = unpack_fields(decoded.corrected);
      bool near = tracked.near || tracked.written;
      TB_CHECK(f.state == (near ? kNear : kZero), "%s: page %#llx is %s", when, (unsigned long long)tracked.page,
               state_name(f.state));
      bool incompressible = tracked.incompressible && !tracked.written;
      TB_CHECK(f.incompressible == incompressible, "%s: page %#llx has incompressible %d, expected %d (initially %d, "
               "%s)",
               when, (unsigned long long)tracked.page, f.incompressible, incompressible, tracked.incompressible,
               tracked.written ? "written" : "never written");
      if (near) {
        bool referenced = tracked.referenced || tracked.accessed;
        TB_CHECK(f.referenced == referenced, "%s: page %#llx has referenced %d, expected %d (initially %d, %s)", when,
                 (unsigned long long)tracked.page, f.referenced, referenced, tracked.referenced,
                 tracked.accessed ? "accessed" : "never accessed");
      }
      set_bits += f.incompressible + f.referenced;
    }
    tb_note("flags_same_set: %s: flags of %zu pages match, %u bits set", when, pages.size(), set_bits);
  };

  // Bursts of single-line requests accepted back to back, so lookups of one set follow each other cycle by cycle
  const unsigned rounds = unsigned(bench.args.num("rounds", 24));
  unsigned reads = 0, writes = 0;
  for (unsigned round = 0; round < rounds; round++) {
    std::vector<std::pair<size_t, HostTxnPtr>> batch;
    unsigned count = bench.rng.range(4, 24);
    for (unsigned i = 0; i < count; i++) {
      size_t pick = bench.rng.below(unsigned(pages.size()));
      auto& tracked = pages[pick];
      bool write = bench.rng.chance(25) || (round == rounds - 1 && i < 2);
      uint8_t id = uint8_t(bench.rng.below(32));
      unsigned line = bench.rng.below(64);
      auto txn = write ? line_write(bench.rng, id, tracked.page, line, 1) : line_read(id, tracked.page, line, 1);
      batch.emplace_back(pick, txn);
      bench.host.push(txn);
      write ? writes++ : reads++;
    }
    bench.drain();
    for (auto& [pick, txn] : batch) {
      TB_CHECK(txn->write ? txn->bresp == kOkay : txn->poisoned_beats() == 0, "request to page %#llx failed",
               (unsigned long long)pages[pick].page);
      pages[pick].accessed = true;
      if (txn->write) pages[pick].written = true;
    }
    if (round % 8 == 7) check_table(("round " + std::to_string(round + 1)).c_str());
  }
  tb_note("flags_same_set: %u reads and %u writes of 16 pages in sets 3 and 4", reads, writes);

  // QUARANTINE of NEAR pages while other pages of the same set are read, then RELEASE
  std::vector<size_t> targets;
  for (size_t i = 0; i < 8 && targets.size() < 2; i++)
    if (pages[i].near || pages[i].written) targets.push_back(i);
  TB_CHECK(targets.size() == 2, "fewer than two NEAR pages in set 3");
  uint32_t frames[2];
  for (unsigned i = 0; i < 2; i++) frames[i] = unpack_fields(bench.read_raw_entry(pages[targets[i]].page)).frame;
  uint32_t free_before = bench.apb_read(MTC_FREE_FRAMES);
  for (size_t i = 2; i < 8; i++) {
    bench.host.push(line_read(uint8_t(i), pages[i].page, 5, 1));
    pages[i].accessed = true;
  }
  for (unsigned i = 0; i < 2; i++) {
    uint64_t page = pages[targets[i]].page;
    bench.model.page(page).may_error = true;
    bench.model.page(page).quarantine_on_error = false;
    bench.apb_write(MTC_CMD_PAGE, uint32_t(page));
    bench.apb_write(MTC_CMD, MTC_OP_QUARANTINE);
    bench.host.push(line_read(uint8_t(40 + i), pages[(i + 3) % 8].page, 9, 1));
    bench.run_until([&] { return !(bench.apb_read(MTC_CMD_STATUS) & MTC_CMD_STATUS_BUSY); }, 20000,
                    "QUARANTINE to finish");
    bench.model.page(page).quarantined_since = bench.cycle;
  }
  bench.drain();
  uint32_t status = bench.command(MTC_OP_FLUSH);
  TB_CHECK(!(status & MTC_CMD_STATUS_ERROR), "FLUSH ended with an error (CMD_STATUS %#x)", status);
  for (unsigned i = 0; i < 2; i++) {
    uint64_t page = pages[targets[i]].page;
    EntryFields f = unpack_fields(bench.read_raw_entry(page));
    TB_CHECK(f.state == kQuarantined && f.incompressible && f.frame == frames[i], "quarantined NEAR page %#llx reads "
             "%s with incompressible %d and frame %u, expected its frame %u to stay valid",
             (unsigned long long)page, state_name(f.state), f.incompressible, f.frame, frames[i]);
  }
  for (unsigned i = 0; i < 2; i++) {
    uint64_t page = pages[targets[i]].page;
    status = bench.command(MTC_OP_RELEASE, page);
    TB_CHECK(!(status & MTC_CMD_STATUS_ERROR), "RELEASE of page %#llx ended with CMD_STATUS %#x",
             (unsigned long long)page, status);
    bench.model.release(page, bench.cycle);
    pages[targets[i]] = Tracked{page, false, false, false};
  }
  bench.run_until([&] { return bench.apb_read(MTC_FREE_FRAMES) >= free_before + 2; }, 20000,
                  "the two released frames to return");
  bench.run(500);
  uint32_t free_after = bench.apb_read(MTC_FREE_FRAMES);
  TB_CHECK(free_after == free_before + 2, "FREE_FRAMES went from %u to %u after releasing two NEAR pages",
           free_before, free_after);
  check_table("after QUARANTINE and RELEASE");
  expect_log_codes(bench, "flags_same_set", {});
  print_stats(bench, "flags_same_set");
  bench.audit();
}

// R4-2: JOB_TIMEOUT swept across the time a second and third read wait for the decoder, so the watchdog fires
// before, at and after the decoder takes their start
TOP_TEST(withdraw_watchdog) {
  Layout& l = bench.model.layout;
  const unsigned first = unsigned(bench.args.num("first", 100));
  const unsigned last = unsigned(bench.args.num("last", 700));
  const unsigned stride = unsigned(bench.args.num("stride", 6));
  const unsigned rounds = (last - first) / stride + 1;
  const unsigned together = unsigned(bench.args.num("together", 3));
  l.page_count = 64 + 3 * rounds;
  l.frame_count = 3 * rounds + 16;
  bench.clear_table();
  preload_near_range(bench, 0, 4);
  auto contents = far_contents(3 * rounds);
  for (unsigned i = 0; i < 3 * rounds; i++) bench.preload_far(64 + i, contents[i], i % 4 == 3);
  for (MemModel* memory : {&bench.near, &bench.far}) {
    memory->config.latency_min = memory->config.latency_max = 60;
    memory->config.ready_percent = 100;
  }
  bench.start();
  bench.host.config.valid_percent = 100;
  bench.host.config.rready_percent = 100;
  bench.host.config.bready_percent = 100;

  unsigned timeouts = 0, retired = 0, partial = 0, full = 0, clean = 0, late_writes = 0;
  uint64_t slowest = 0;
  for (unsigned round = 0; round < rounds; round++) {
    uint32_t timeout = first + round * stride;
    // Every fourth round lowers the bound only after the jobs have started
    bool mid_job = round % 4 == 3;
    if (!mid_job) bench.apb_write(MTC_JOB_TIMEOUT, timeout);
    std::vector<HostTxnPtr> reads;
    for (unsigned k = 0; k < together; k++) {
      uint64_t page = 64 + 3 * round + k;
      auto& info = bench.model.page(page);
      info.may_error = true;
      info.quarantine_on_error = false;
      auto read = line_read(uint8_t(k), page, 60, 4);
      reads.push_back(read);
      bench.host.push(read);
    }
    if (mid_job) {
      bench.run(80);
      bench.apb_write(MTC_JOB_TIMEOUT, timeout);
      late_writes++;
    }
    uint64_t pushed = bench.cycle;
    auto all_done = [&] {
      for (auto& read : reads)
        if (!read->done) return false;
      return true;
    };
    while (!all_done() && bench.cycle - pushed < 15000) bench.run(10);
    if (!all_done()) {
      std::string text;
      for (auto& read : reads)
        text += " [page " + std::to_string(read->page()) + (read->accepted ? " accepted" : " not accepted") + ", " +
                std::to_string(read->beats_seen) + " of 4 beats]";
      tb_fail("JOB_TIMEOUT %u%s: reads of FAR pages still open 15,000 cycles after they were issued:%s",
              timeout, mid_job ? " (written mid-job)" : "", text.c_str());
    }
    bench.drain();
    for (auto& read : reads) {
      unsigned poisoned = read->poisoned_beats();
      poisoned == read->rpoison.size() ? full++ : poisoned ? partial++ : clean++;
      slowest = std::max(slowest, read->done_cycle - read->accept_cycle);
    }

    // A job that timed out leaves its page as it was, so a read with the normal bound returns the page
    bench.apb_write(MTC_JOB_TIMEOUT, MTC_JOB_TIMEOUT_RESET);
    bench.run(200);
    for (unsigned k = 0; k < 3; k++) bench.model.page(64 + 3 * round + k).may_error = false;
    for (unsigned k = 0; k < 3; k++) bench.host.push(line_read(uint8_t(8 + k), 64 + 3 * round + k, 0, 64));
    bench.drain();
    auto log = bench.pop_log();
    for (auto& entry : log) {
      TB_CHECK(entry.code == MTC_ERR_JOB_TIMEOUT || entry.code == MTC_ERR_RETIRED, "withdraw_watchdog: log code %u "
               "for page %#llx",
               entry.code, (unsigned long long)entry.page);
      timeouts += entry.code == MTC_ERR_JOB_TIMEOUT;
      retired += entry.code == MTC_ERR_RETIRED;
    }
  }
  bench.run(2000);
  auto counters = bench.read_counters();
  tb_note("withdraw_watchdog: JOB_TIMEOUT %u to %u in steps of %u (%u written mid-job), reads clean %u, partly "
          "poisoned %u, fully poisoned %u, slowest %llu cycles; JOB_TIMEOUT %u PROMOTION %u RETIRED %u, %u timeouts "
          "logged",
          first, first + (rounds - 1) * stride, stride, late_writes, clean, partial, full,
          (unsigned long long)slowest, counters[MTC_CNT_JOB_TIMEOUT], counters[MTC_CNT_PROMOTION],
          counters[MTC_CNT_RETIRED], timeouts);
  TB_CHECK(counters[MTC_CNT_JOB_TIMEOUT] == timeouts, "JOB_TIMEOUT counter %u, %u entries logged",
           counters[MTC_CNT_JOB_TIMEOUT], timeouts);
  TB_CHECK(timeouts > 0 && clean > 0, "the sweep never reached both a timeout and a clean read");
  TB_CHECK(counters[MTC_CNT_RETIRED] == retired, "RETIRED counter %u, %u entries logged", counters[MTC_CNT_RETIRED],
           retired);

  // Every frame is held by a NEAR page, retired, or back in the allocator
  bench.audit();
  TableView table = read_table(bench);
  uint32_t free_frames = bench.apb_read(MTC_FREE_FRAMES);
  TB_CHECK(free_frames + table.states[kNear] + retired == l.frame_count,
           "FREE_FRAMES %u with %u NEAR pages, %u frames retired and %llu frames", free_frames, table.states[kNear],
           retired, (unsigned long long)l.frame_count);
  print_stats(bench, "withdraw_watchdog");
}

// R4-2 and R4-3: demand reads issued at stepped delays after a background stream starts, so they preempt
// background promotions before and after the decoder has taken them; then the cap must still admit a job
TOP_TEST(preempt_withdraw) {
  Layout& l = bench.model.layout;
  const unsigned demands = unsigned(bench.args.num("demands", 24));
  l.page_count = 512;
  l.frame_count = 192;
  bench.clear_table();
  preload_near_range(bench, 0, 8);
  auto contents = far_contents(64 + demands);
  std::set<uint64_t> background_sectors;
  for (unsigned i = 0; i < 64; i++) {
    auto loaded = bench.preload_far(100 + i, contents[i], i % 3 == 2);
    mark_referenced(bench, loaded.page);
    background_sectors.insert(loaded.sector);
  }
  std::vector<uint64_t> demand_pages;
  for (unsigned i = 0; i < demands; i++) {
    bench.preload_far(300 + i, contents[64 + i]);
    demand_pages.push_back(300 + i);
  }
  bench.near.config.latency_min = 20;
  bench.near.config.latency_max = 40;
  bench.far.config.latency_min = bench.far.config.latency_max = 60;
  bench.start();
  bench.host.config.valid_percent = 100;
  bench.host.config.rready_percent = 100;

  BackgroundWatch watch;
  uint64_t stream_started = 0;
  unsigned streams = 0;
  watch.on_far_read = [&](uint64_t addr) {
    if (addr % kSectorBytes == 0 && background_sectors.count(addr / kSectorBytes)) {
      stream_started = bench.cycle;
      streams++;
    }
  };
  watch.attach(bench);
  set_policy(bench, 0, 0, 100, 0x100000, 0x100000);
  bench.enable(true, true);

  std::vector<uint64_t> latencies;
  for (unsigned i = 0; i < demands; i++) {
    unsigned before = streams;
    uint64_t waited = bench.cycle;
    while (streams == before && bench.cycle - waited < 30000) bench.run(1);
    if (streams == before) {
      tb_note("preempt_withdraw: no background stream left to meet after %u demand reads", i);
      break;
    }
    uint64_t delay = (i * 37) % 420;
    bench.run(delay);
    auto read = i % 2 ? line_read(uint8_t(16 + i % 16), demand_pages[i], 63, 1)
                      : line_read(uint8_t(16 + i % 16), demand_pages[i], 0, 64);
    bench.host.push(read);
    bench.run_until([&] { return read->done; }, 40000, "the demand read");
    latencies.push_back(read->done_cycle - read->accept_cycle);
    TB_CHECK(read->poisoned_beats() == 0, "demand read of page %#llx poisoned", (unsigned long long)demand_pages[i]);
    TB_CHECK(latencies.back() <= kStreamBound, "demand read of page %#llx, issued %llu cycles after a background "
             "stream started, took %llu cycles from AR",
             (unsigned long long)demand_pages[i], (unsigned long long)(bench.cycle - stream_started),
             (unsigned long long)latencies.back());
  }
  bench.drain();
  quiesce(bench);
  auto counters = bench.read_counters();
  std::string text;
  for (uint64_t latency : latencies) text += " " + std::to_string(latency);
  tb_note("preempt_withdraw: demand reads AR to last beat:%s", text.c_str());
  tb_note("preempt_withdraw: %u background streams started, PROMOTION %u PREEMPT %u JOB_TIMEOUT %u", streams,
          counters[MTC_CNT_PROMOTION], counters[MTC_CNT_PREEMPT], counters[MTC_CNT_JOB_TIMEOUT]);
  TB_CHECK(counters[MTC_CNT_PREEMPT] > 0, "no background promotion was preempted, so the case was not reached");
  TB_CHECK(counters[MTC_CNT_JOB_TIMEOUT] == 0, "JOB_TIMEOUT %u", counters[MTC_CNT_JOB_TIMEOUT]);
  expect_log_codes(bench, "preempt_withdraw", {});
  expect_admission(bench, watch, "preempted background promotions");
  bench.on_cycle = nullptr;
  expect_log_codes(bench, "preempt_withdraw", {});
  print_stats(bench, "preempt_withdraw");
  bench.audit();
}

// R4-3: sweep locks that fail because a demand request got there first, background jobs withdrawn by their
// watchdog, the sweep switched off in the middle of jobs, and every demotion outcome. After each, a bucket of
// exactly one admission must still admit a job.
TOP_TEST(reservation_return) {
  Layout& l = bench.model.layout;
  l.page_count = 512;
  l.frame_count = 160;
  bench.clear_table();
  auto contents = far_contents(96);
  std::vector<uint64_t> near_pages, far_pages;
  for (unsigned i = 0; i < 24; i++) {
    std::shared_ptr<PageBytes> content;
    if (i % 6 == 0)
      content = std::make_shared<PageBytes>();  // all zero
    else if (i % 6 == 1)
      content = random_page(bench.rng);  // incompressible
    else
      content = contents[i];
    bench.preload_near(i, content);
    near_pages.push_back(i);
  }
  for (unsigned i = 0; i < 72; i++) {
    auto loaded = bench.preload_far(100 + i, contents[24 + i], i % 3 == 2);
    mark_referenced(bench, loaded.page);
    far_pages.push_back(loaded.page);
  }
  bench.far.config.latency_min = bench.far.config.latency_max = 60;
  bench.start();
  BackgroundWatch watch;
  watch.attach(bench);
  expect_admission(bench, watch, "reset");

  // Demand reads of the referenced FAR pages while the sweep promotes them
  set_policy(bench, 0, 0, 100, 0x100000, 0x100000);
  bench.enable(true, true);
  for (unsigned i = 0; i < 36; i++) {
    bench.run(bench.rng.range(0, 300));
    uint64_t page = far_pages[bench.rng.below(36)];
    bench.host.push(line_read(uint8_t(i % 16), page, bench.rng.below(64), 1));
  }
  bench.drain();
  expect_log_codes(bench, "reservation_return", {});
  expect_admission(bench, watch, "sweep locks racing demand reads");

  // Background promotions whose watchdog fires while they wait for the decoder
  set_policy(bench, 0, 0, 136, 0x100000, 0x100000);
  bench.apb_write(MTC_JOB_TIMEOUT, 160);
  bench.enable(true, true);
  bench.run(12000);
  quiesce(bench);
  bench.apb_write(MTC_JOB_TIMEOUT, MTC_JOB_TIMEOUT_RESET);
  unsigned timed_out = 0;
  expect_log_codes(bench, "reservation_return", {MTC_ERR_JOB_TIMEOUT, MTC_ERR_RETIRED}, &timed_out);
  tb_note("reservation_return: %u timeouts and retired frames logged with JOB_TIMEOUT 160", timed_out);
  expect_admission(bench, watch, "background jobs ended by their watchdog");

  // The sweep switched off and on at random points of its jobs
  for (unsigned i = 0; i < 12; i++) {
    set_policy(bench, i % 2 ? uint32_t(l.frame_count + 1) : 0, 0, 100, 0x100000, 0x100000);
    bench.enable(true, true);
    bench.run(bench.rng.range(20, 900));
    bench.enable(true, false);
    bench.run(bench.rng.range(0, 40));
  }
  expect_admission(bench, watch, "the sweep switched off in the middle of jobs");

  // Demotions of zero, incompressible and compressible pages, some hit by host writes
  set_policy(bench, uint32_t(l.frame_count + 1), uint32_t(l.frame_count + 1), 0, 0x100000, 0x100000);
  bench.enable(true, true);
  for (unsigned i = 0; i < 40; i++) {
    bench.run(bench.rng.range(50, 400));
    bench.host.push(line_write(bench.rng, uint8_t(i % 16), near_pages[bench.rng.below(24)], bench.rng.below(64), 1));
  }
  bench.drain();
  bench.run(6000);
  quiesce(bench);
  auto counters = bench.read_counters();
  tb_note("reservation_return: PROMOTION %u PREEMPT %u DEMOTION %u ZERO_PAGE %u INCOMPRESSIBLE %u ABORT %u "
          "JOB_TIMEOUT %u",
          counters[MTC_CNT_PROMOTION], counters[MTC_CNT_PREEMPT], counters[MTC_CNT_DEMOTION],
          counters[MTC_CNT_ZERO_PAGE], counters[MTC_CNT_INCOMPRESSIBLE], counters[MTC_CNT_ABORT],
          counters[MTC_CNT_JOB_TIMEOUT]);
  expect_log_codes(bench, "reservation_return", {});
  expect_admission(bench, watch, "demotions with every outcome");
  TB_CHECK(counters[MTC_CNT_ZERO_PAGE] > 0 && counters[MTC_CNT_INCOMPRESSIBLE] > 0 && counters[MTC_CNT_DEMOTION] > 0,
           "not every demotion outcome was reached");
  bench.on_cycle = nullptr;
  expect_log_codes(bench, "reservation_return", {});
  print_stats(bench, "reservation_return");
  bench.audit();
}

// A host write with AWLEN 255 at every size that allows it, on NEAR, ZERO and FAR pages, and reads with ARLEN 255
TOP_TEST(awlen_255) {
  bench.clear_table();
  preload_near_range(bench, 0, 4);
  std::vector<uint64_t> targets = {0, 1, 2, 3};
  for (uint64_t page = 10; page < 14; page++) {
    bench.preload_zero(page);
    targets.push_back(page);
  }
  auto contents = far_contents(4);
  for (unsigned i = 0; i < 4; i++) {
    bench.preload_far(20 + i, contents[i]);
    targets.push_back(20 + i);
  }
  bench.start();

  unsigned writes = 0;
  std::vector<HostTxnPtr> all;
  for (uint64_t page : targets) {
    for (unsigned size = 0; size <= 4; size++) {
      unsigned bytes = 1u << size;
      uint64_t offset = bytes * bench.rng.below((4096 - 256 * bytes) / bytes + 1);
      if (size > 0 && size < 4 && bench.rng.chance(50)) offset += bench.rng.below(bytes);
      auto write = make_write(uint8_t(bench.rng.below(8)), (page << 12) + offset, 255, size, kIncr, bench.rng,
                              bench.rng.chance(50));
      bench.host.push(write);
      all.push_back(write);
      writes++;
      if (bench.rng.chance(50)) {
        uint64_t read_offset = bytes * bench.rng.below((4096 - 256 * bytes) / bytes + 1);
        auto read = make_read(uint8_t(bench.rng.below(8)), (page << 12) + read_offset, 255, size, kIncr);
        bench.host.push(read);
        all.push_back(read);
      }
    }
  }
  bench.drain();
  for (auto& txn : all)
    if (txn->write)
      TB_CHECK(txn->bresp == kOkay, "AWLEN 255 write to page %#llx answered %u", (unsigned long long)txn->page(),
               txn->bresp);
  for (uint64_t page : targets) bench.host.push(line_read(1, page, 0, 64));
  bench.drain();
  tb_note("awlen_255: %u writes with AWLEN 255 (sizes 0 to 4) on NEAR, ZERO and FAR pages", writes);
  expect_log_codes(bench, "awlen_255", {});
  print_stats(bench, "awlen_255");
  bench.audit();
}

// Far streams with a matching CRC that end short of 4,096 bytes or carry an overlong length field
TOP_TEST(fmt_short_length) {
  bench.clear_table();
  preload_near_range(bench, 0, 4);
  struct Case {
    const char* name;
    std::vector<uint8_t> stream;
    std::set<unsigned> codes;
    unsigned good_bytes = 0;  // lines below this may carry data, every line from it on is poisoned
    uint64_t page = 0;
  };
  std::vector<Case> cases;
  const std::set<unsigned> format_codes = {MTC_ERR_FMT_ZERO_OFFSET, MTC_ERR_FMT_OFFSET_RANGE,
                                           MTC_ERR_FMT_LITERAL_OVER, MTC_ERR_FMT_MATCH_OVER,
                                           MTC_ERR_FMT_INPUT_OVER, MTC_ERR_FMT_END_RULE,
                                           MTC_ERR_FMT_SHORT, MTC_ERR_FMT_LENGTH_FIELD};

  // Legal sequences that stop at 3,020 and at 4,095 bytes
  cases.push_back(Case{"block of 3,020 bytes",
                       encode_block({Piece{random_bytes(bench.rng, 100), 50, 2900}, Piece{random_bytes(bench.rng, 20)}}),
                       {MTC_ERR_FMT_SHORT}});
  cases.push_back(Case{"block of 4,095 bytes",
                       encode_block({Piece{random_bytes(bench.rng, 64), 64, 4000}, Piece{random_bytes(bench.rng, 31)}}),
                       {MTC_ERR_FMT_SHORT}});
  cases.push_back(Case{"one literal", encode_block({Piece{random_bytes(bench.rng, 1)}}), {MTC_ERR_FMT_SHORT}});

  // Length fields whose extension bytes pass every page-sized count
  for (unsigned run : {17u, 300u, 1100u}) {
    std::vector<uint8_t> literal_run = {0xf0};
    literal_run.insert(literal_run.end(), run, 255);
    literal_run.push_back(7);
    auto filler = random_bytes(bench.rng, 1400);
    literal_run.insert(literal_run.end(), filler.begin(), filler.end());
    cases.push_back(Case{"literal length field", literal_run, format_codes});

    std::vector<uint8_t> match_run = encode_block({Piece{random_bytes(bench.rng, 16), 0, 0}});
    match_run[0] |= 0x0f;
    match_run.push_back(16);
    match_run.push_back(0);
    match_run.insert(match_run.end(), run, 255);
    match_run.push_back(3);
    filler = random_bytes(bench.rng, 600);
    match_run.insert(match_run.end(), filler.begin(), filler.end());
    cases.push_back(Case{"match length field", match_run, format_codes});
  }
  for (unsigned run : {3500u}) {
    std::vector<uint8_t> longest = {0xf0};
    longest.insert(longest.end(), run, 255);
    longest.push_back(9);
    auto filler = random_bytes(bench.rng, 60);
    longest.insert(longest.end(), filler.begin(), filler.end());
    cases.push_back(Case{"literal length field of 3,500 bytes", longest, format_codes});
    longest = encode_block({Piece{random_bytes(bench.rng, 16), 0, 0}});
    longest[0] |= 0x0f;
    longest.push_back(16);
    longest.push_back(0);
    longest.insert(longest.end(), run, 255);
    longest.push_back(9);
    filler = random_bytes(bench.rng, 40);
    longest.insert(longest.end(), filler.begin(), filler.end());
    cases.push_back(Case{"match length field of 3,500 bytes", longest, format_codes});
  }
  std::vector<uint8_t> endless = {0xf0};
  endless.insert(endless.end(), 2000, 255);
  cases.push_back(Case{"literal length field to the end of the stream", endless, format_codes});
  endless = encode_block({Piece{random_bytes(bench.rng, 20), 0, 0}});
  endless[0] |= 0x0f;
  endless.push_back(20);
  endless.push_back(0);
  endless.insert(endless.end(), 2000, 255);
  cases.push_back(Case{"match length field to the end of the stream", endless, format_codes});

  // A stored length that cuts a legal stream short, with the CRC of the stored bytes
  auto whole = far_contents(1);
  std::vector<uint8_t> cut(LZ4_compressBound(4096));
  int length = LZ4_compress_default(reinterpret_cast<const char*>(whole[0]->data()),
                                    reinterpret_cast<char*>(cut.data()), 4096, int(cut.size()));
  cut.resize(size_t(length) - 40);
  cases.push_back(Case{"stored length 40 bytes short", cut, format_codes});

  uint64_t page = 64;
  for (auto& entry : cases) {
    TB_CHECK(entry.stream.size() <= kStreamMax, "case %s is %zu bytes", entry.name, entry.stream.size());
    PageBytes decoded{};
    int result = LZ4_decompress_safe(reinterpret_cast<const char*>(entry.stream.data()),
                                     reinterpret_cast<char*>(decoded.data()), int(entry.stream.size()), 4096);
    TB_CHECK(result != 4096, "case %s decodes to a whole page with liblz4", entry.name);
    auto prefix = std::make_shared<PageBytes>();
    entry.good_bytes = good_prefix(entry.stream, *prefix);
    entry.page = page++;
    bench.preload_stream(entry.page, entry.stream, unsigned((entry.stream.size() + 511) / 512));
    bench.model.set_content(entry.page, prefix);
    auto& info = bench.model.page(entry.page);
    info.may_error = true;
    info.quarantine_on_error = true;
  }
  bench.start();
  bench.host.config.rready_percent = 100;

  unsigned short_seen = 0, length_field_seen = 0;
  for (auto& entry : cases) {
    uint32_t format_before = read_counter(bench, MTC_CNT_FMT);
    auto read = line_read(1, entry.page, 0, 64);
    bench.host.push(read);
    bench.drain();
    bench.run(100);
    TB_CHECK(read->done_cycle - read->accept_cycle <= kStreamBound, "%s: %llu cycles from AR to the last beat",
             entry.name, (unsigned long long)(read->done_cycle - read->accept_cycle));
    for (unsigned line = entry.good_bytes / 64; line < 64; line++)
      TB_CHECK(read->rpoison[line] && read->rresp[line] == kSlverr, "%s: line %u past the %u bytes decoded is not "
               "poisoned",
               entry.name, line, entry.good_bytes);
    auto log = bench.pop_log();
    TB_CHECK(log.size() == 1, "%s: %zu log entries", entry.name, log.size());
    TB_CHECK(entry.codes.count(log[0].code), "%s: logged code %u", entry.name, log[0].code);
    TB_CHECK(log[0].page == entry.page && log[0].source == MTC_SRC_MIGRATE && log[0].quarantined,
             "%s: logged page %#llx source %u quarantined %d", entry.name, (unsigned long long)log[0].page,
             log[0].source, log[0].quarantined);
    TB_CHECK(read_counter(bench, MTC_CNT_FMT) == format_before + 1, "%s: FMT counter did not count the error",
             entry.name);
    short_seen += log[0].code == MTC_ERR_FMT_SHORT;
    length_field_seen += log[0].code == MTC_ERR_FMT_LENGTH_FIELD;
    tb_note("fmt_short_length: %s (%zu bytes): code %u, %u poisoned lines, liblz4 decodes %u bytes", entry.name,
            entry.stream.size(), log[0].code, read->poisoned_beats(), entry.good_bytes);

    // The page is QUARANTINED, so a second read fails at once
    auto again = line_read(2, entry.page, 0, 1);
    bench.host.push(again);
    bench.drain();
    TB_CHECK(again->rpoison[0], "%s: page answers after the error", entry.name);
  }
  TB_CHECK(bench.apb_read(MTC_IRQ_STATUS) & MTC_IRQ_FMT, "FMT interrupt status not raised");
  tb_note("fmt_short_length: %zu streams, %u ended on ErrFmtShort and %u on ErrFmtLengthField", cases.size(),
          short_seen, length_field_seen);
  print_stats(bench, "fmt_short_length");
  bench.audit();
}

// Demotions of a class whose region is full end at EMPTY_RING, and resume once a release frees a slot
TOP_TEST(empty_ring_single) {
  Layout& l = bench.model.layout;
  l.page_count = 256;
  l.frame_count = 64;
  l.class_slot_count[1] = 2;
  bench.clear_table();
  const unsigned near_count = 6;
  for (unsigned i = 0; i < near_count; i++) bench.preload_near(i, headed_page(bench.rng, 150 + 20 * i));
  auto held = bench.preload_far(100, headed_page(bench.rng, 200));
  bench.preload_far(101, headed_page(bench.rng, 220));
  TB_CHECK(held.size_class == 1, "class-1 page compressed to class %u", held.size_class);
  bench.start();
  uint32_t free_before = bench.apb_read(MTC_FREE_FRAMES);

  set_policy(bench, uint32_t(l.frame_count + 1), uint32_t(l.frame_count + 1), 0, 0x100000, 0x100000);
  bench.enable(true, true);
  bench.run_until([&] { return read_counter(bench, MTC_CNT_EMPTY_RING) >= 3; }, 60000, "three EMPTY_RING outcomes");
  quiesce(bench);
  auto counters = bench.read_counters();
  tb_note("empty_ring_single: full class 1: EMPTY_RING %u DEMOTION %u ZERO_PAGE %u INCOMPRESSIBLE %u",
          counters[MTC_CNT_EMPTY_RING], counters[MTC_CNT_DEMOTION], counters[MTC_CNT_ZERO_PAGE],
          counters[MTC_CNT_INCOMPRESSIBLE]);
  TB_CHECK(counters[MTC_CNT_DEMOTION] == 0 && counters[MTC_CNT_ZERO_PAGE] == 0 &&
               counters[MTC_CNT_INCOMPRESSIBLE] == 0,
           "a demotion committed although class 1 has no free slot");
  TB_CHECK(bench.apb_read(MTC_FREE_FRAMES) == free_before, "FREE_FRAMES %u, %u before the storm",
           bench.apb_read(MTC_FREE_FRAMES), free_before);
  uint32_t status = bench.command(MTC_OP_FLUSH);
  TB_CHECK(!(status & MTC_CMD_STATUS_ERROR), "FLUSH ended with CMD_STATUS %#x", status);
  TableView table = read_table(bench);
  for (unsigned i = 0; i < near_count; i++)
    TB_CHECK(table.entries[i].state == kNear, "page %u is %s after EMPTY_RING", i, state_name(table.entries[i].state));
  for (unsigned i = 0; i < near_count; i++) bench.host.push(line_read(uint8_t(i), i, 0, 64));
  bench.drain();

  // A released FAR page gives its slot back, and one demotion of class 1 then commits
  status = bench.command(MTC_OP_RELEASE, 100);
  TB_CHECK(!(status & MTC_CMD_STATUS_ERROR), "RELEASE ended with CMD_STATUS %#x", status);
  bench.model.release(100, bench.cycle);
  bench.enable(true, true);
  bench.run_until([&] { return read_counter(bench, MTC_CNT_DEMOTION) >= 1; }, 60000,
                  "a class-1 demotion after the release");
  bench.run(4000);
  quiesce(bench);
  counters = bench.read_counters();
  tb_note("empty_ring_single: after the release: EMPTY_RING %u DEMOTION %u", counters[MTC_CNT_EMPTY_RING],
          counters[MTC_CNT_DEMOTION]);
  TB_CHECK(counters[MTC_CNT_DEMOTION] == 1, "DEMOTION %u with one free slot", counters[MTC_CNT_DEMOTION]);
  expect_log_codes(bench, "empty_ring_single", {});
  for (unsigned i = 0; i < near_count; i++) bench.host.push(line_read(uint8_t(i), i, 0, 64));
  bench.drain();
  print_stats(bench, "empty_ring_single");
  bench.audit();
}

// Host lookups that meet QUARANTINE commands, error fills and RELEASE on their own page
TOP_TEST(lookup_meets_command) {
  Layout& l = bench.model.layout;
  l.page_count = 4096;
  bench.clear_table();
  preload_near_range(bench, 0, 32);
  auto contents = far_contents(8);
  for (unsigned i = 0; i < 8; i++) bench.preload_far(64 + i, contents[i]);
  // Two entries with a double-bit error, each read by several transactions at once
  for (uint64_t page : {80, 81}) {
    bench.preload_near(page, random_page(bench.rng));
    Entry128 raw = bench.read_raw_entry(page);
    raw.flip(6);
    raw.flip(40);
    bench.write_raw_entry(page, raw);
    bench.model.page(page).may_error = true;
    bench.model.page(page).location_cleared = true;
  }
  bench.near.config.latency_min = 2;
  bench.near.config.latency_max = 30;
  bench.start();
  bench.host.config.valid_percent = 100;

  std::vector<uint64_t> quarantined;
  for (unsigned round = 0; round < 16; round++) {
    uint64_t page = round < 8 ? round : 64 + (round - 8);
    auto& info = bench.model.page(page);
    info.may_error = true;
    info.quarantine_on_error = false;
    for (unsigned k = 0; k < 6; k++) bench.host.push(line_read(uint8_t(k), page, bench.rng.below(64), 1));
    bench.run(bench.rng.range(0, 12));
    bench.apb_write(MTC_CMD_PAGE, uint32_t(page));
    bench.apb_write(MTC_CMD, MTC_OP_QUARANTINE);
    for (unsigned k = 0; k < 4; k++) bench.host.push(line_read(uint8_t(8 + k), page, bench.rng.below(64), 1));
    bench.run_until([&] { return !(bench.apb_read(MTC_CMD_STATUS) & MTC_CMD_STATUS_BUSY); }, 40000,
                    "QUARANTINE to finish");
    info.quarantined_since = bench.cycle;
    bench.drain();
    quarantined.push_back(page);
  }
  for (uint64_t page : {80, 81})
    for (unsigned k = 0; k < 8; k++) bench.host.push(line_read(uint8_t(k), page, k, 1));
  bench.drain();

  // Reads issued after each command ended must fail
  for (uint64_t page : quarantined) {
    auto read = line_read(3, page, 0, 1);
    bench.host.push(read);
    bench.drain();
    TB_CHECK(read->rpoison[0], "page %#llx answers after QUARANTINE", (unsigned long long)page);
  }
  unsigned logged = 0;
  expect_log_codes(bench, "lookup_meets_command", {MTC_ERR_META_UNCORRECTED}, &logged);
  TB_CHECK(logged == 2, "%u uncorrectable entries logged for two damaged pages", logged);
  uint32_t free_before = bench.apb_read(MTC_FREE_FRAMES);
  for (uint64_t page : quarantined) {
    uint32_t status = bench.command(MTC_OP_RELEASE, page);
    TB_CHECK(!(status & MTC_CMD_STATUS_ERROR), "RELEASE of page %#llx ended with CMD_STATUS %#x",
             (unsigned long long)page, status);
    bench.model.release(page, bench.cycle);
  }
  bench.run_until([&] { return bench.apb_read(MTC_FREE_FRAMES) >= free_before + 8; }, 20000,
                  "the frames of the released NEAR pages");
  for (uint64_t page : quarantined) bench.host.push(line_read(4, page, 0, 64));
  bench.drain();
  print_stats(bench, "lookup_meets_command");
  bench.audit();
}

// R4-3: BW_BURST cut below one admission while two admitted demotions hold their reservations. No further job
// may start while the depth stays below 7,680, and the two must finish.
TOP_TEST(bw_cut_under_jobs) {
  Layout& l = bench.model.layout;
  l.page_count = 256;
  l.frame_count = 64;
  bench.clear_table();
  auto contents = far_contents(24);
  for (unsigned i = 0; i < 24; i++) bench.preload_near(i, contents[i]);
  bench.start();

  // Demotion starts, one frame read at line 0 of its frame each
  std::vector<uint64_t> starts;
  bool pending = false;
  bench.on_cycle = [&] {
    Vmtc_top* t = bench.top;
    unsigned id = t->near_arid_o;
    bool frame_read = (id >> 6) == kSourceMigrate && ((id >> 4) & 3) == 1 && (id & kBackgroundBit);
    if (t->near_arvalid_o && !pending && frame_read && t->near_araddr_o % 4096 == 0) starts.push_back(bench.cycle);
    pending = t->near_arvalid_o && !t->near_arready_i;
  };

  // A full bucket, then the sweep, then the cut as soon as the first job reads its frame
  const uint32_t cut = uint32_t(bench.args.num("cut", 1024));
  set_policy(bench, uint32_t(l.frame_count + 1), uint32_t(l.frame_count + 1), 0, MTC_BW_BYTES_RESET,
             MTC_BW_BURST_RESET);
  bench.run(5 * 1024);
  bench.enable(true, true);
  bench.run_until([&] { return !starts.empty(); }, 20000, "the first demotion frame read");
  bench.apb_write(MTC_BW_BURST, cut);
  uint64_t cut_cycle = bench.cycle;
  const uint64_t hold = bench.args.num("hold", 12000);
  bench.run(hold);
  unsigned started = unsigned(starts.size());
  auto counters = bench.read_counters();
  std::string text;
  for (uint64_t cycle : starts) text += " " + std::to_string(int64_t(cycle) - int64_t(cut_cycle));
  tb_note("bw_cut_under_jobs: BW_BURST cut from %u to %u at the first frame read, demotion frame reads at cycles "
          "from the cut:%s; DEMOTION %u INCOMPRESSIBLE %u JOB_TIMEOUT %u",
          MTC_BW_BURST_RESET, cut, text.c_str(), counters[MTC_CNT_DEMOTION], counters[MTC_CNT_INCOMPRESSIBLE],
          counters[MTC_CNT_JOB_TIMEOUT]);
  TB_CHECK(started <= MTC_BW_BURST_RESET / kAdmitBytes, "%u demotions started with a bucket of %u and BW_BURST %u "
           "for %llu cycles after the cut",
           started, MTC_BW_BURST_RESET, cut, (unsigned long long)hold);
  TB_CHECK(counters[MTC_CNT_DEMOTION] + counters[MTC_CNT_INCOMPRESSIBLE] == started,
           "%u demotions started but DEMOTION %u INCOMPRESSIBLE %u", started, counters[MTC_CNT_DEMOTION],
           counters[MTC_CNT_INCOMPRESSIBLE]);
  TB_CHECK(counters[MTC_CNT_JOB_TIMEOUT] == 0, "JOB_TIMEOUT %u", counters[MTC_CNT_JOB_TIMEOUT]);

  // Back to the reset depth, demotions resume
  bench.apb_write(MTC_BW_BURST, MTC_BW_BURST_RESET);
  bench.run_until([&] { return starts.size() > started; }, 20000, "a demotion after BW_BURST was restored");
  quiesce(bench);
  bench.on_cycle = nullptr;
  expect_log_codes(bench, "bw_cut_under_jobs", {});
  for (uint64_t page = 0; page < 24; page++) bench.host.push(line_read(uint8_t(page), page, 0, 64));
  bench.drain();
  print_stats(bench, "bw_cut_under_jobs");
  bench.audit();
}

// R4-3: with one admission per refill, the sweep waits unlocked at its next page until the refill. A demand read
// of that page lands shortly before the refill, so the sweep's lock meets a locked or changed page. The sweep
// must give its reservation back and go on to the next page.
TOP_TEST(sweep_lock_meets_demand) {
  Layout& l = bench.model.layout;
  l.page_count = 256;
  l.frame_count = 128;
  bench.clear_table();
  preload_near_range(bench, 0, 8);
  const unsigned far_count = 48;
  auto contents = far_contents(far_count);
  std::map<uint64_t, uint64_t> page_of_sector;
  for (unsigned i = 0; i < far_count; i++) {
    auto loaded = bench.preload_far(100 + i, contents[i]);
    mark_referenced(bench, loaded.page);
    page_of_sector[loaded.sector] = loaded.page;
  }
  bench.far.config.latency_min = bench.far.config.latency_max = 60;
  bench.start();
  bench.host.config.valid_percent = 100;
  bench.host.config.rready_percent = 100;

  // Background streams by page, from the far AR at their first sector
  std::vector<std::pair<uint64_t, uint64_t>> streams;  // cycle, page
  BackgroundWatch watch;
  watch.on_far_read = [&](uint64_t addr) {
    auto found = page_of_sector.find(addr / kSectorBytes);
    if (addr % kSectorBytes == 0 && found != page_of_sector.end()) streams.emplace_back(bench.cycle, found->second);
  };
  watch.attach(bench);
  set_policy(bench, 0, 0, 100, kAdmitBytes, kAdmitBytes);
  bench.enable(true, true);
  auto next_stream = [&](const char* what) {
    size_t before = streams.size();
    bench.run_until([&] { return streams.size() > before; }, 12000, what);
    return streams.back();
  };
  next_stream("the first background stream");
  auto second = next_stream("the second background stream");
  uint64_t phase = second.first % 1024;

  static const unsigned leads[] = {8, 24, 48, 96, 160, 240, 400, 700};
  unsigned met = 0, trials = 0;
  std::map<uint64_t, uint64_t> read_cycle;
  for (unsigned lead : leads) {
    uint64_t candidate = streams.back().second + 1;
    if (candidate >= 100 + far_count - 2) break;
    uint64_t refill = bench.cycle - bench.cycle % 1024 + phase;
    while (refill < bench.cycle + lead + 2) refill += 1024;
    bench.run(refill - lead - bench.cycle);
    auto read = line_read(uint8_t(trials), candidate, 63, 1);
    bench.host.push(read);
    auto seen = next_stream("a background stream after the demand read");
    bench.run_until([&] { return read->done; }, 20000, "the demand read");
    TB_CHECK(read->poisoned_beats() == 0, "demand read of page %#llx poisoned", (unsigned long long)candidate);
    read_cycle[candidate] = read->done_cycle;
    if (seen.second != candidate) met++;
    tb_note("sweep_lock_meets_demand: read of page %#llx %u cycles before the refill, next background stream page "
            "%#llx at %lld cycles from the refill",
            (unsigned long long)candidate, lead, (unsigned long long)seen.second,
            (long long)(int64_t(seen.first) - int64_t(refill)));
    trials++;
  }
  next_stream("background streams after the trials");
  bench.drain();
  quiesce(bench);
  auto counters = bench.read_counters();
  tb_note("sweep_lock_meets_demand: %u trials, %u in which the demand read took the page from the sweep, %zu "
          "background streams; PROMOTION %u PREEMPT %u",
          trials, met, streams.size(), counters[MTC_CNT_PROMOTION], counters[MTC_CNT_PREEMPT]);
  TB_CHECK(met > 0, "the demand read never took the sweep's page, so the case was not reached");
  for (auto& [cycle, page] : streams) {
    auto found = read_cycle.find(page);
    TB_CHECK(found == read_cycle.end() || cycle < found->second, "the sweep streamed page %#llx %llu cycles after a "
             "demand read had brought it near",
             (unsigned long long)page, (unsigned long long)(found == read_cycle.end() ? 0 : cycle - found->second));
  }
  expect_log_codes(bench, "sweep_lock_meets_demand", {});
  bench.on_cycle = nullptr;
  print_stats(bench, "sweep_lock_meets_demand");
  bench.audit();
}

// R4-2: one demand read at a time whose watchdog fires while its far beats are still on their way, so before its
// decode starts, or with +far_latency=60 in the middle of its decode. The read must end, and the frame the job
// took must come back, because every write to it answers.
TOP_TEST(timeout_before_decode) {
  Layout& l = bench.model.layout;
  l.page_count = 256;
  l.frame_count = 32;
  bench.clear_table();
  preload_near_range(bench, 0, 4);
  auto contents = far_contents(4);
  for (unsigned i = 0; i < 4; i++) bench.preload_far(64 + i, contents[i]);
  const unsigned far_latency = unsigned(bench.args.num("far_latency", 800));
  const uint32_t timeout = uint32_t(bench.args.num("timeout", 300));
  bench.far.config.latency_min = bench.far.config.latency_max = far_latency;
  bench.far.config.ready_percent = 100;
  bench.start();
  bench.host.config.rready_percent = 100;
  bench.apb_write(MTC_JOB_TIMEOUT, timeout);

  unsigned frame_writes = 0;
  bench.near.on_aw = [&](uint8_t id, uint64_t, unsigned) { frame_writes += (id >> 6) == kSourceMigrate; };
  uint32_t free_before = bench.apb_read(MTC_FREE_FRAMES);
  for (unsigned i = 0; i < 4; i++) {
    uint64_t page = 64 + i;
    auto& info = bench.model.page(page);
    info.may_error = true;
    info.quarantine_on_error = false;
    auto read = i % 2 ? line_read(uint8_t(i), page, 0, 64) : line_read(uint8_t(i), page, 60, 4);
    bench.host.push(read);
    uint64_t bound = timeout + far_latency + kStreamBound;
    uint64_t pushed = bench.cycle;
    while (!read->done && bench.cycle - pushed < 4 * bound) bench.run(10);
    TB_CHECK(read->done, "read of page %#llx has %u of %zu beats %llu cycles after it was issued, JOB_TIMEOUT %u and "
             "far latency %u",
             (unsigned long long)page, read->beats_seen, read->beats.size(), (unsigned long long)(bench.cycle - pushed),
             timeout, far_latency);
    TB_CHECK(far_latency < timeout || read->poisoned_beats() == read->beats.size(), "read of page %#llx returned data "
             "although its job timed out before the stream arrived",
             (unsigned long long)page);
    bench.drain();
    bench.run(far_latency + 400);
  }
  auto counters = bench.read_counters();
  auto log = bench.pop_log();
  unsigned timeouts = 0, retired = 0;
  for (auto& entry : log) {
    tb_note("timeout_before_decode: log code %u page %#llx syndrome %#x", entry.code, (unsigned long long)entry.page,
            entry.syndrome);
    timeouts += entry.code == MTC_ERR_JOB_TIMEOUT;
    retired += entry.code == MTC_ERR_RETIRED;
  }
  uint32_t free_after = bench.apb_read(MTC_FREE_FRAMES);
  tb_note("timeout_before_decode: JOB_TIMEOUT %u, far latency %u: %u timeouts and %u retired frames logged, %u "
          "frame writes issued, FREE_FRAMES %u before and %u after",
          timeout, far_latency, timeouts, retired, frame_writes, free_before, free_after);
  TB_CHECK(timeouts == 4 && counters[MTC_CNT_JOB_TIMEOUT] == 4, "%u timeouts logged, JOB_TIMEOUT counter %u",
           timeouts, counters[MTC_CNT_JOB_TIMEOUT]);
  TB_CHECK(retired == 0 && free_after == free_before, "%u frames retired and FREE_FRAMES %u after %u, although no "
           "frame write failed (%u issued)",
           retired, free_after, free_before, frame_writes);

  // The pages stayed FAR, so reads with the normal bound return them
  bench.apb_write(MTC_JOB_TIMEOUT, MTC_JOB_TIMEOUT_RESET);
  for (unsigned i = 0; i < 4; i++) bench.model.page(64 + i).may_error = false;
  for (unsigned i = 0; i < 4; i++) bench.host.push(line_read(uint8_t(i), 64 + i, 0, 64));
  bench.drain(100000);
  bench.near.on_aw = nullptr;
  print_stats(bench, "timeout_before_decode");
  bench.audit();
}

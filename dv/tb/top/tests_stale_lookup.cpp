// Lookups still in flight when a host request is answered
#include "mtc_regs.h"
#include "races.h"

namespace {

bool job_frame_write(uint8_t near_id) { return (near_id >> 6) == 3 && ((near_id >> 4) & 3) == 0; }

}  // namespace

// A whole-page write to a FAR page whose promotion fails its first, second or third frame write, with a retry
// backstop of one to three cycles and other host traffic keeping the trackers busy. The write answers SLVERR,
// the job logs NEAR_SLVERR and RETIRED, the page's stream is read once and the page stays FAR.
TOP_TEST(failed_promotion_backstop) {
  const unsigned trials = unsigned(bench.args.num("trials", 12));
  Layout& layout = bench.model.layout;
  bench.clear_table();
  preload_near_range(bench, 0, 32);
  std::vector<uint64_t> background;
  for (uint64_t page = 0; page < 32; page++) background.push_back(page);

  auto contents = compressible_of_class(PageClass::Elf, trials);
  std::map<uint64_t, uint64_t> page_of_sector;
  std::vector<PreloadedFar> targets;
  for (unsigned i = 0; i < trials; i++) {
    targets.push_back(bench.preload_far(256 + i, contents[i]));
    bench.model.page(256 + i).job_may_fail = true;
    page_of_sector[targets.back().sector] = targets.back().page;
  }
  bench.start();

  // Frame writes of the job counted, the chosen one answers SLVERR
  unsigned fail_at = 0;
  unsigned frame_writes = 0;
  bench.near.on_write_burst = [&](uint8_t id, uint64_t addr, unsigned, const std::vector<std::vector<uint8_t>>&,
                                  unsigned& resp, bool& land) {
    if (!job_frame_write(id) || addr < layout.frame_base || addr >= layout.frame_addr(layout.frame_count)) return;
    if (++frame_writes != fail_at) return;
    resp = kSlverr;
    land = false;
  };
  std::map<uint64_t, unsigned> stream_reads;
  bench.far.on_ar = [&](uint8_t, uint64_t addr, unsigned) {
    if (addr % kSectorBytes) return;
    auto found = page_of_sector.find(addr / kSectorBytes);
    if (found != page_of_sector.end()) stream_reads[found->second]++;
  };

  TrafficOptions options;
  options.write_percent = 40;
  options.ids = 16;
  unsigned stale = 0;
  for (unsigned trial = 0; trial < trials; trial++) {
    const PreloadedFar& target = targets[trial];
    const unsigned backstop = 1 + bench.rng.below(3);
    fail_at = 1 + bench.rng.below(3);
    frame_writes = 0;
    bench.apb_write(MTC_RETRY_BACKSTOP, backstop);

    for (unsigned i = 0; i < 12; i++)
      bench.host.push(random_txn(bench.rng, background[bench.rng.below(unsigned(background.size()))], options));
    auto write = line_write(bench.rng, 31, target.page, 0, 64);
    bench.host.push(write);
    for (unsigned i = 0; i < 160; i++)
      bench.host.push(random_txn(bench.rng, background[bench.rng.below(unsigned(background.size()))], options));
    bench.drain(400000);

    // A promotion started by a stale lookup would read the stream again and commit in this time
    bench.run(6000);

    unsigned near_reports = 0, retired = 0;
    for (auto& entry : bench.pop_log()) {
      TB_CHECK(entry.code == MTC_ERR_NEAR_SLVERR || entry.code == MTC_ERR_RETIRED,
               "trial %u: log code %u for page %#llx", trial, entry.code, (unsigned long long)entry.page);
      near_reports += entry.code == MTC_ERR_NEAR_SLVERR;
      retired += entry.code == MTC_ERR_RETIRED;
    }
    uint32_t status = bench.command(MTC_OP_FLUSH);
    TB_CHECK(!(status & MTC_CMD_STATUS_ERROR), "FLUSH ended with an error (CMD_STATUS %#x)", status);
    EntryFields fields = unpack_fields(secded_decode(bench.read_raw_entry(target.page)).corrected);

    tb_note("trial %u: backstop %u, frame write %u of %u failed, write %s, stream read %u times, page %s", trial,
            backstop, fail_at, frame_writes, write->bresp == kSlverr ? "SLVERR" : "OKAY",
            stream_reads[target.page], state_name(fields.state));
    TB_CHECK(frame_writes >= fail_at, "trial %u: the promotion wrote %u frame lines, none failed", trial,
             frame_writes);
    TB_CHECK(write->bresp == kSlverr, "trial %u: write to page %#llx answered %u after its promotion failed", trial,
             (unsigned long long)target.page, write->bresp);
    TB_CHECK(near_reports == 1 && retired == 1, "trial %u: %u NEAR_SLVERR and %u RETIRED reports", trial,
             near_reports, retired);
    bool again = stream_reads[target.page] != 1 || fields.state != kFar;
    if (again)
      tb_note("trial %u: page %#llx promoted again after its write answered SLVERR", trial,
              (unsigned long long)target.page);
    stale += again;
  }
  TB_CHECK(stale == 0, "%u of %u pages were promoted again after their write answered SLVERR", stale, trials);
  bench.audit();
}

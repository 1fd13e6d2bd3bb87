#include <lz4.h>

#include <algorithm>
#include <set>

#include "Vmtc_top.h"
#include "mtc_regs.h"
#include "races.h"

namespace {

constexpr uint64_t kStreamBound = 1200;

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
                                           MTC_ERR_FMT_SHORT};

  // Legal sequences that stop at 3,020 and at 4,095 bytes
  cases.push_back(Case{
      "block of 3,020 bytes",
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

  unsigned short_seen = 0;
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
    tb_note("fmt_short_length: %s (%zu bytes): code %u, %u poisoned lines, liblz4 decodes %u bytes", entry.name,
            entry.stream.size(), log[0].code, read->poisoned_beats(), entry.good_bytes);

    // The page is QUARANTINED, so a second read fails at once
    auto again = line_read(2, entry.page, 0, 1);
    bench.host.push(again);
    bench.drain();
    TB_CHECK(again->rpoison[0], "%s: page answers after the error", entry.name);
  }
  TB_CHECK(bench.apb_read(MTC_IRQ_STATUS) & MTC_IRQ_FMT, "FMT interrupt status not raised");
  tb_note("fmt_short_length: %zu streams, %u ended on ErrFmtShort", cases.size(), short_seen);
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

// Two reads of one FAR page with no free frame: the second waits for the first serve job and is served again
TOP_TEST(serve_same_page) {
  Layout& l = bench.model.layout;
  l.page_count = 256;
  l.frame_count = 8;
  bench.clear_table();
  preload_near_range(bench, 0, 8);
  auto contents = far_contents(8);
  std::vector<uint64_t> pages;
  for (unsigned i = 0; i < 8; i++) {
    bench.preload_far(64 + i, contents[i], i % 2);
    pages.push_back(64 + i);
  }
  bench.start();
  TB_CHECK(bench.apb_read(MTC_FREE_FRAMES) == 0, "FREE_FRAMES %u with every frame preloaded",
           bench.apb_read(MTC_FREE_FRAMES));
  bench.host.config.valid_percent = 100;

  for (uint64_t page : pages) {
    bench.host.push(line_read(1, page, 0, 32));
    bench.host.push(line_read(2, page, 32, 32));
    if (page % 2) bench.host.push(line_read(3, page, 63, 1));
    bench.drain();
  }
  auto counters = bench.read_counters();
  tb_note("serve_same_page: %zu FAR pages read by two or three reads at once, SERVE %u PROMOTION %u", pages.size(),
          counters[MTC_CNT_SERVE], counters[MTC_CNT_PROMOTION]);
  TB_CHECK(counters[MTC_CNT_PROMOTION] == 0, "PROMOTION %u without a free frame", counters[MTC_CNT_PROMOTION]);
  TB_CHECK(counters[MTC_CNT_SERVE] >= pages.size(), "SERVE %u for %zu pages", counters[MTC_CNT_SERVE], pages.size());
  expect_log_codes(bench, "serve_same_page", {});

  // A served page stays FAR with its reference bit set
  uint32_t status = bench.command(MTC_OP_FLUSH);
  TB_CHECK(!(status & MTC_CMD_STATUS_ERROR), "FLUSH ended with CMD_STATUS %#x", status);
  for (uint64_t page : pages) {
    EntryFields f = unpack_fields(bench.read_raw_entry(page));
    TB_CHECK(f.state == kFar && f.referenced, "served page %#llx is %s with referenced %d",
             (unsigned long long)page, state_name(f.state), f.referenced);
  }
  print_stats(bench, "serve_same_page");
  bench.audit();
}

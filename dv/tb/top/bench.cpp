#include "bench.h"

#include <lz4.h>
#include <lz4hc.h>
#include <zlib.h>

#include "Vmtc_top.h"
#include "mtc_regs.h"
#include "verilated.h"

namespace {

Bench* the_bench = nullptr;

AxiPort near_port(Vmtc_top* t) {
  AxiPort p;
  p.awid = &t->near_awid_o;
  p.awaddr = &t->near_awaddr_o;
  p.awlen = &t->near_awlen_o;
  p.awsize = &t->near_awsize_o;
  p.awburst = &t->near_awburst_o;
  p.awvalid = &t->near_awvalid_o;
  p.awready = &t->near_awready_i;
  p.wdata = t->near_wdata_o.data();
  p.wstrb = &t->near_wstrb_o;
  p.wlast = &t->near_wlast_o;
  p.wvalid = &t->near_wvalid_o;
  p.wready = &t->near_wready_i;
  p.bid = &t->near_bid_i;
  p.bresp = &t->near_bresp_i;
  p.bvalid = &t->near_bvalid_i;
  p.bready = &t->near_bready_o;
  p.arid = &t->near_arid_o;
  p.araddr = &t->near_araddr_o;
  p.arlen = &t->near_arlen_o;
  p.arsize = &t->near_arsize_o;
  p.arburst = &t->near_arburst_o;
  p.arvalid = &t->near_arvalid_o;
  p.arready = &t->near_arready_i;
  p.rdata = t->near_rdata_i.data();
  p.rid = &t->near_rid_i;
  p.rresp = &t->near_rresp_i;
  p.rlast = &t->near_rlast_i;
  p.rvalid = &t->near_rvalid_i;
  p.rready = &t->near_rready_o;
  return p;
}

AxiPort far_port(Vmtc_top* t) {
  AxiPort p;
  p.awid = &t->far_awid_o;
  p.awaddr = &t->far_awaddr_o;
  p.awlen = &t->far_awlen_o;
  p.awsize = &t->far_awsize_o;
  p.awburst = &t->far_awburst_o;
  p.awvalid = &t->far_awvalid_o;
  p.awready = &t->far_awready_i;
  p.wdata = t->far_wdata_o.data();
  p.wstrb = &t->far_wstrb_o;
  p.wlast = &t->far_wlast_o;
  p.wvalid = &t->far_wvalid_o;
  p.wready = &t->far_wready_i;
  p.bid = &t->far_bid_i;
  p.bresp = &t->far_bresp_i;
  p.bvalid = &t->far_bvalid_i;
  p.bready = &t->far_bready_o;
  p.arid = &t->far_arid_o;
  p.araddr = &t->far_araddr_o;
  p.arlen = &t->far_arlen_o;
  p.arsize = &t->far_arsize_o;
  p.arburst = &t->far_arburst_o;
  p.arvalid = &t->far_arvalid_o;
  p.arready = &t->far_arready_i;
  p.rdata = t->far_rdata_i.data();
  p.rid = &t->far_rid_i;
  p.rresp = &t->far_rresp_i;
  p.rlast = &t->far_rlast_i;
  p.rvalid = &t->far_rvalid_i;
  p.rready = &t->far_rready_o;
  return p;
}

}  // namespace

void tb_fail(const char* format, ...) {
  static bool failing = false;
  va_list list;
  va_start(list, format);
  fprintf(stdout, "FAIL at cycle %llu: ", (unsigned long long)tb_cycle());
  vfprintf(stdout, format, list);
  fprintf(stdout, "\n");
  va_end(list);
  fflush(stdout);

  // The error log and counters usually say which unit gave up
  if (the_bench && !failing && the_bench->model.enabled) {
    failing = true;
    the_bench->host_frozen = true;
    the_bench->watchdog_cycles = ~0ULL >> 1;
    Vmtc_top* top = the_bench->top;
    top->host_arvalid_i = top->host_awvalid_i = top->host_wvalid_i = 0;
    top->host_rready_i = top->host_bready_i = 1;
    top->apb_psel_i = 0;
    top->apb_penable_i = 0;
    the_bench->run(100);
    auto counters = the_bench->read_counters();
    std::string text;
    for (size_t n = 0; n < counters.size(); n++)
      if (counters[n]) text += " [" + std::to_string(n) + "]=" + std::to_string(counters[n]);
    fprintf(stdout, "counters:%s\n", text.c_str());
    for (auto& entry : the_bench->pop_log())
      fprintf(stdout, "log: code %u source %u page %#llx syndrome %#x quarantined %d\n", entry.code, entry.source,
              (unsigned long long)entry.page, entry.syndrome, entry.quarantined);
  }
  fflush(stdout);
  if (the_bench) the_bench->top->final();
  exit(1);
}

void tb_note(const char* format, ...) {
  va_list list;
  va_start(list, format);
  vfprintf(stdout, format, list);
  fprintf(stdout, "\n");
  va_end(list);
  fflush(stdout);
}

uint64_t tb_cycle() { return the_bench ? the_bench->cycle : 0; }

uint64_t Plusargs::num(const std::string& key, uint64_t fallback) const {
  auto found = values.find(key);
  return found == values.end() ? fallback : strtoull(found->second.c_str(), nullptr, 0);
}

std::string Plusargs::str(const std::string& key, const std::string& fallback) const {
  auto found = values.find(key);
  return found == values.end() ? fallback : found->second;
}

Bench::Bench(VerilatedContext* context_in, const Plusargs& args_in)
    : top(new Vmtc_top(context_in)),
      context(context_in),
      args(args_in),
      seed(args_in.num("seed", 1)),
      rng(seed * 7919 + 1),
      host(top, seed * 31 + 2),
      near("near", 64, 8, 6, near_port(top), seed * 37 + 3),
      far("far", 32, 4, 5, far_port(top), seed * 41 + 4) {
  the_bench = this;
  host.observer = &model;
  near.trace = args.has("trace_near");
  far.trace = args.has("trace_far");
  model.allow_any_poison = args.has("allow_poison");
  check_bitmap = args.has("audit_bitmap");
  unsigned near_latency = unsigned(args.num("near_latency", 60));
  unsigned far_latency = unsigned(args.num("far_latency", 60));
  unsigned jitter = unsigned(args.num("jitter", 20));
  near.config.latency_min = near_latency > jitter ? near_latency - jitter : 1;
  near.config.latency_max = near_latency + jitter;
  far.config.latency_min = far_latency > jitter ? far_latency - jitter : 1;
  far.config.latency_max = far_latency + jitter;
  near.config.interleave_percent = unsigned(args.num("near_interleave", 0));
  top->clk_i = 0;
  top->rst_ni = 1;
  top->apb_psel_i = 0;
  top->apb_penable_i = 0;
  host.reset();
  near.reset();
  far.reset();
  top->eval();
}

Bench::~Bench() {
  top->final();
  delete top;
  the_bench = nullptr;
}

void Bench::check_reset_outputs(const char* when) {
  struct Signal {
    const char* name;
    unsigned value;
  } signals[] = {
      {"host_awready_o", top->host_awready_o}, {"host_wready_o", top->host_wready_o},
      {"host_arready_o", top->host_arready_o}, {"host_rvalid_o", top->host_rvalid_o},
      {"host_bvalid_o", top->host_bvalid_o},   {"near_awvalid_o", top->near_awvalid_o},
      {"near_wvalid_o", top->near_wvalid_o},   {"near_arvalid_o", top->near_arvalid_o},
      {"near_rready_o", top->near_rready_o},   {"near_bready_o", top->near_bready_o},
      {"far_awvalid_o", top->far_awvalid_o},   {"far_wvalid_o", top->far_wvalid_o},
      {"far_arvalid_o", top->far_arvalid_o},   {"far_rready_o", top->far_rready_o},
      {"far_bready_o", top->far_bready_o},     {"apb_pready_o", top->apb_pready_o},
      {"irq_o", top->irq_o},
  };
  for (auto& signal : signals)
    TB_CHECK(signal.value == 0, "%s is high %s", signal.name, when);
}

// Checked while a response can be on its way, which is what the memory side relies on
void Bench::check_always() {
  if (near.outstanding())
    TB_CHECK(top->near_rready_o && top->near_bready_o, "near RREADY or BREADY low with near traffic outstanding");
  if (far.outstanding()) TB_CHECK(top->far_rready_o, "far RREADY low with far reads outstanding");
}

void Bench::step() {
  top->eval();
  if (in_reset_) {
    if (strict_reset || reset_cycles_ > 0) check_reset_outputs("in reset");
  } else if (out_of_reset < 3) {
    check_reset_outputs("in the synchronizing cycles after reset");
  } else {
    check_always();
  }
  if (!host_frozen) host.sample();
  near.sample();
  far.sample();
  if (on_cycle && !in_reset_) on_cycle();

  top->clk_i = 1;
  top->eval();
  cycle++;
  if (!in_reset_) out_of_reset++;
  if (in_reset_) reset_cycles_++;
  context->timeInc(1);

  if (!in_reset_) {
    if (!host_frozen) host.drive();
    near.drive();
    far.drive();
  }
  top->clk_i = 0;
  top->eval();
  context->timeInc(1);

  if (host.outstanding() && cycle - host.last_progress > watchdog_cycles)
    tb_fail("watchdog: no host response for %llu cycles with %u reads and %u writes outstanding (near %u, far %u)",
            (unsigned long long)watchdog_cycles, host.reads_outstanding(), host.outstanding() - host.reads_outstanding(),
            near.outstanding(), far.outstanding());
  TB_CHECK(!context->gotError(), "an assertion fired");
}

void Bench::run(uint64_t cycles) {
  for (uint64_t i = 0; i < cycles; i++) step();
}

void Bench::run_until(const std::function<bool()>& done, uint64_t limit, const char* what) {
  uint64_t start = cycle;
  while (!done()) {
    if (cycle - start > limit) tb_fail("timeout after %llu cycles waiting for %s", (unsigned long long)limit, what);
    step();
  }
}

void Bench::drain(uint64_t limit) {
  host.last_progress = cycle;
  run_until([&] { return host.idle(); }, limit, "host traffic to drain");
  model.check_settled();
}

void Bench::reset(unsigned cycles) {
  // Reset is asserted with an edge, because the flops start from random values
  in_reset_ = true;
  reset_cycles_ = 0;
  top->rst_ni = 1;
  top->eval();
  top->rst_ni = 0;
  top->eval();
  host.reset();
  near.reset();
  far.reset();
  top->apb_psel_i = 0;
  top->apb_penable_i = 0;
  for (unsigned i = 0; i < cycles; i++) step();
  top->rst_ni = 1;
  in_reset_ = false;
  out_of_reset = 0;
  host.last_progress = cycle;
  model.enabled = false;

  // Inputs for the first cycle after reset
  host.drive();
}

uint32_t Bench::apb_read(uint32_t addr, bool expect_error) {
  top->apb_psel_i = 1;
  top->apb_penable_i = 0;
  top->apb_pwrite_i = 0;
  top->apb_paddr_i = addr;
  top->apb_pstrb_i = 0;
  step();
  top->apb_penable_i = 1;
  unsigned waits = 0;
  uint32_t data = 0;
  bool error = false;
  for (;;) {
    top->eval();
    bool ready = top->apb_pready_o;
    data = top->apb_prdata_o;
    error = top->apb_pslverr_o;
    step();
    if (ready) break;
    TB_CHECK(++waits < 100, "APB read of %#x never completes", addr);
  }
  top->apb_psel_i = 0;
  top->apb_penable_i = 0;
  TB_CHECK(waits == 1, "APB read of %#x took %u wait states, expected 1", addr, waits);
  TB_CHECK(error == expect_error, "APB read of %#x: PSLVERR %d", addr, error);
  return data;
}

void Bench::apb_write(uint32_t addr, uint32_t data, bool expect_error) {
  top->apb_psel_i = 1;
  top->apb_penable_i = 0;
  top->apb_pwrite_i = 1;
  top->apb_paddr_i = addr;
  top->apb_pwdata_i = data;
  top->apb_pstrb_i = 0xf;
  step();
  top->apb_penable_i = 1;
  unsigned waits = 0;
  bool error = false;
  for (;;) {
    top->eval();
    bool ready = top->apb_pready_o;
    error = top->apb_pslverr_o;
    step();
    if (ready) break;
    TB_CHECK(++waits < 100, "APB write of %#x never completes", addr);
  }
  top->apb_psel_i = 0;
  top->apb_penable_i = 0;
  TB_CHECK(waits == 1, "APB write of %#x took %u wait states, expected 1", addr, waits);
  TB_CHECK(error == expect_error, "APB write of %#x = %#x: PSLVERR %d", addr, data, error);
}

uint32_t Bench::command(unsigned op, uint64_t page, uint64_t limit) {
  if (op == MTC_OP_QUARANTINE || op == MTC_OP_RELEASE) apb_write(MTC_CMD_PAGE, uint32_t(page));
  apb_write(MTC_CMD, op);
  uint64_t start = cycle;
  uint32_t status = 0;
  for (;;) {
    status = apb_read(MTC_CMD_STATUS);
    if (!(status & MTC_CMD_STATUS_BUSY) && (status & MTC_CMD_STATUS_DONE)) break;
    TB_CHECK(cycle - start < limit, "command %u never finished (CMD_STATUS %#x)", op, status);
    run(8);
  }
  unsigned op_seen = (status & MTC_CMD_STATUS_OP_MASK) >> MTC_CMD_STATUS_OP_SHIFT;
  TB_CHECK(op_seen == op, "CMD_STATUS reports op %u after command %u", op_seen, op);
  return status;
}

void Bench::clear_table() {
  near.fill(model.layout.table_base, 0, model.layout.page_count * 16);
}

void Bench::write_raw_entry(uint64_t page, const Entry128& entry) {
  uint8_t bytes[16];
  entry.to_bytes(bytes);
  near.poke(model.layout.entry_addr(page), bytes, 16);
}

void Bench::write_entry(uint64_t page, const EntryFields& fields) { write_raw_entry(page, encode_entry(fields)); }

Entry128 Bench::read_raw_entry(uint64_t page) const {
  uint8_t bytes[16];
  near.peek(model.layout.entry_addr(page), bytes, 16);
  return Entry128::from_bytes(bytes);
}

uint32_t Bench::preload_near(uint64_t page, std::shared_ptr<PageBytes> content) {
  uint32_t frame = frames_used++;
  TB_CHECK(frame < model.layout.frame_count, "preload: out of frames");
  near.poke(model.layout.frame_addr(frame), content->data(), 4096);
  EntryFields fields;
  fields.state = kNear;
  fields.frame = frame;
  write_entry(page, fields);
  model.set_content(page, content);
  model.page(page).preloaded_near = true;
  return frame;
}

PreloadedFar Bench::preload_stream(uint64_t page, const std::vector<uint8_t>& stream, unsigned size_class,
                                   bool correct_crc) {
  PreloadedFar result;
  result.page = page;
  result.size_class = size_class;
  result.stream = stream;
  uint32_t slot = slots_used[size_class]++;
  TB_CHECK(slot < model.layout.class_slot_count[size_class], "preload: class %u out of slots", size_class);
  result.sector = uint32_t(model.layout.class_sector_base[size_class] + uint64_t(size_class) * slot);
  uint64_t base = uint64_t(result.sector) * kSectorBytes;
  far.poke(base, stream.data(), stream.size());
  for (size_t i = stream.size(); i % 32; i++) {
    uint8_t junk = uint8_t(rng.next());
    far.poke(base + i, &junk, 1);
  }
  result.crc = uint32_t(crc32(0, stream.data(), unsigned(stream.size())));
  EntryFields fields;
  fields.state = kFar;
  fields.sector = result.sector;
  fields.size_class = size_class;
  fields.length = unsigned(stream.size());
  fields.crc = correct_crc ? result.crc : result.crc ^ 0x1;
  write_entry(page, fields);
  return result;
}

PreloadedFar Bench::preload_far(uint64_t page, std::shared_ptr<PageBytes> content, bool high_compression) {
  std::vector<uint8_t> stream(LZ4_compressBound(4096));
  int length = high_compression
                   ? LZ4_compress_HC(reinterpret_cast<const char*>(content->data()),
                                     reinterpret_cast<char*>(stream.data()), 4096, int(stream.size()), 9)
                   : LZ4_compress_default(reinterpret_cast<const char*>(content->data()),
                                          reinterpret_cast<char*>(stream.data()), 4096, int(stream.size()));
  TB_CHECK(length > 0 && length <= int(kStreamMax), "preload: page %#llx compresses to %d bytes",
           (unsigned long long)page, length);
  stream.resize(size_t(length));
  model.set_content(page, content);
  return preload_stream(page, stream, unsigned((length + 511) / 512));
}

void Bench::preload_zero(uint64_t page) {
  write_entry(page, EntryFields{});
  model.set_content(page, nullptr);
}

void Bench::program_layout() {
  const Layout& l = model.layout;
  apb_write(MTC_PAGE_COUNT, uint32_t(l.page_count));
  apb_write(MTC_TABLE_BASE_LO, uint32_t(l.table_base));
  apb_write(MTC_TABLE_BASE_HI, uint32_t(l.table_base >> 32));
  apb_write(MTC_FRAME_BASE_LO, uint32_t(l.frame_base));
  apb_write(MTC_FRAME_BASE_HI, uint32_t(l.frame_base >> 32));
  apb_write(MTC_FRAME_COUNT, uint32_t(l.frame_count));
  apb_write(MTC_RING_BASE_LO, uint32_t(l.ring_base));
  apb_write(MTC_RING_BASE_HI, uint32_t(l.ring_base >> 32));
  apb_write(MTC_BITMAP_BASE_LO, uint32_t(l.bitmap_base));
  apb_write(MTC_BITMAP_BASE_HI, uint32_t(l.bitmap_base >> 32));
  for (unsigned c = 1; c < 8; c++) {
    apb_write(MTC_CLASS_SECTOR_BASE(c), uint32_t(l.class_sector_base[c]));
    apb_write(MTC_CLASS_SLOT_COUNT(c), uint32_t(l.class_slot_count[c]));
  }
  apb_write(MTC_WRITE_WAIT_TIMEOUT, uint32_t(args.num("write_wait_timeout", 0x10000)));
  apb_write(MTC_JOB_TIMEOUT, uint32_t(args.num("job_timeout", 0x1000)));
  apb_write(MTC_RETRY_BACKSTOP, uint32_t(args.num("retry_backstop", 0x100)));
  apb_write(MTC_LOW_WATERMARK, uint32_t(args.num("low_watermark", 0)));
  apb_write(MTC_HIGH_WATERMARK, uint32_t(args.num("high_watermark", l.frame_count + 1)));
  apb_write(MTC_IRQ_ENABLE, MTC_IRQ_ALL);
}

void Bench::enable(bool on, bool migrate) {
  apb_write(MTC_CTRL, (on ? MTC_CTRL_ENABLE : 0) | (migrate ? MTC_CTRL_MIGRATE_ENABLE : 0));
  model.enabled = on;
  if (on && migrate) model.sweep_ran = true;
}

std::vector<uint32_t> Bench::read_counters() {
  // A job reports its error a little after its last poisoned beat
  run(200);
  std::vector<uint32_t> counters;
  for (unsigned n = 0; n < MTC_COUNTERS; n++) counters.push_back(apb_read(MTC_COUNTER(n)));
  return counters;
}

std::vector<Bench::LogEntry> Bench::pop_log() {
  std::vector<LogEntry> entries;
  for (unsigned i = 0; i < 70; i++) {
    uint32_t head = apb_read(MTC_LOG_HEAD);
    if (!(head & MTC_LOG_HEAD_VALID)) break;
    LogEntry entry;
    entry.code = head & MTC_LOG_HEAD_CODE_MASK;
    entry.source = (head & MTC_LOG_HEAD_SOURCE_MASK) >> MTC_LOG_HEAD_SOURCE_SHIFT;
    entry.quarantined = head & MTC_LOG_HEAD_QUARANTINED;
    entry.page = apb_read(MTC_LOG_PAGE);
    entry.syndrome = apb_read(MTC_LOG_SYNDROME);
    entries.push_back(entry);
    apb_write(MTC_LOG_POP, 1);
  }
  return entries;
}

void Bench::audit(bool flush) {
  if (flush) {
    uint32_t status = command(MTC_OP_FLUSH);
    TB_CHECK(!(status & MTC_CMD_STATUS_ERROR), "FLUSH ended with an error (CMD_STATUS %#x)", status);
  }
  const Layout& l = model.layout;
  std::map<uint64_t, uint64_t> frame_owner, sector_owner;
  unsigned counts[4] = {};
  bool owners_known = true;
  for (uint64_t page = 0; page < l.page_count; page++) {
    Entry128 raw = read_raw_entry(page);
    if (injected_entry && injected_entry(page, raw)) {
      owners_known = false;
      continue;
    }
    SecdedResult decoded = secded_decode(raw);
    bool risky = model.known(page) && (model.page(page).may_error || model.page(page).quarantined_since != ~0ULL);
    if (decoded.kind != SecdedResult::kClean) {
      TB_CHECK(risky, "audit: page %#llx entry has syndrome %#x", (unsigned long long)page, decoded.syndrome);
      owners_known = false;
      continue;
    }
    EntryFields f = unpack_fields(decoded.corrected);
    counts[f.state]++;
    TB_CHECK(f.reserved == 0, "audit: page %#llx reserved bits %#x", (unsigned long long)page, f.reserved);
    if (f.state == kQuarantined) {
      TB_CHECK(risky, "audit: page %#llx is QUARANTINED without a reason", (unsigned long long)page);
      TB_CHECK(!model.page(page).location_cleared || !f.incompressible,
               "audit: page %#llx is QUARANTINED with a frame it must not keep", (unsigned long long)page);
      continue;
    }
    PageBytes expected = model.page_value(page);
    PageBytes actual{};
    if (f.state == kNear) {
      TB_CHECK(f.frame < l.frame_count, "audit: page %#llx frame %u past FRAME_COUNT", (unsigned long long)page,
               f.frame);
      auto owner = frame_owner.emplace(f.frame, page);
      TB_CHECK(owner.second, "audit: frame %u held by pages %#llx and %#llx", f.frame,
               (unsigned long long)owner.first->second, (unsigned long long)page);
      near.peek(l.frame_addr(f.frame), actual.data(), 4096);
    } else if (f.state == kFar) {
      unsigned c = f.size_class;
      TB_CHECK(c >= 1 && c <= 7 && f.length >= 1 && f.length <= 512 * c, "audit: page %#llx FAR class %u length %u",
               (unsigned long long)page, c, f.length);
      uint64_t offset = f.sector - l.class_sector_base[c];
      TB_CHECK(f.sector >= l.class_sector_base[c] && offset % c == 0 && offset / c < l.class_slot_count[c],
               "audit: page %#llx sector %u is not a slot of class %u", (unsigned long long)page, f.sector, c);
      for (unsigned s = 0; s < c; s++) {
        auto owner = sector_owner.emplace(uint64_t(f.sector) + s, page);
        TB_CHECK(owner.second, "audit: sector %llu held by pages %#llx and %#llx",
                 (unsigned long long)(f.sector + s), (unsigned long long)owner.first->second,
                 (unsigned long long)page);
      }
      std::vector<uint8_t> stream(f.length);
      far.peek(uint64_t(f.sector) * kSectorBytes, stream.data(), f.length);
      uint32_t crc = uint32_t(crc32(0, stream.data(), f.length));
      TB_CHECK(crc == f.crc, "audit: page %#llx stream CRC %#x, entry says %#x", (unsigned long long)page, crc, f.crc);
      int decoded_bytes = LZ4_decompress_safe(reinterpret_cast<const char*>(stream.data()),
                                              reinterpret_cast<char*>(actual.data()), int(f.length), 4096);
      TB_CHECK(decoded_bytes == 4096, "audit: page %#llx stream decodes to %d bytes with liblz4",
               (unsigned long long)page, decoded_bytes);
    }
    if (risky) continue;

    // Setting the reference bit dirties the entry, so the flush must have written it
    if (f.state == kNear && !model.sweep_ran && model.known(page) && model.page(page).referenced_expected)
      TB_CHECK(f.referenced, "audit: NEAR page %#llx was accessed but its table entry has referenced clear",
               (unsigned long long)page);
    for (unsigned line = 0; line < 64; line++) {
      const uint8_t* bytes = actual.data() + 64 * line;
      if (!memcmp(bytes, expected.data() + 64 * line, 64) || model.line_possible(page, line, bytes)) continue;
      for (unsigned i = 64 * line; i < 64 * line + 64; i++)
        TB_CHECK(actual[i] == expected[i], "audit: page %#llx (%s) byte %u is %#04x, model has %#04x",
                 (unsigned long long)page, state_name(f.state), i, actual[i], expected[i]);
    }
  }
  // Retired slots and quarantined entries hold bits the table cannot account for
  if (check_bitmap && owners_known && counts[kQuarantined] == 0 && apb_read(MTC_COUNTER(MTC_CNT_RETIRED)) == 0)
    audit_bitmap(frame_owner, sector_owner);
  tb_note("audit: %u ZERO, %u NEAR, %u FAR, %u QUARANTINED pages match the model", counts[0], counts[1], counts[2],
          counts[3]);
}

// A save returns every prefetched slot to its ring and clears its bit, so
// after it a bitmap bit is set exactly while its slot belongs to a page, and
// every other slot below the bump pointer sits in the ring once
void Bench::audit_bitmap(const std::map<uint64_t, uint64_t>& frame_owner,
                         const std::map<uint64_t, uint64_t>& sector_owner) {
  const Layout& l = model.layout;
  uint32_t ctrl = apb_read(MTC_CTRL);
  apb_write(MTC_CTRL, 0);
  run(2000);
  uint32_t status = command(MTC_OP_SAVE);
  TB_CHECK(!(status & MTC_CMD_STATUS_ERROR), "audit: SAVE ended with an error (CMD_STATUS %#x)", status);

  uint64_t bitmap_line = 0;
  uint64_t ring_line = 0;
  for (unsigned c = 0; c < 8; c++) {
    uint64_t slots = c == 0 ? l.frame_count : l.class_slot_count[c];
    uint64_t bitmap_lines = (slots + 511) / 512;
    uint64_t ring_lines = (slots + 15) / 16;
    std::vector<uint8_t> bits(bitmap_lines * 64);
    if (bitmap_lines) near.peek(l.bitmap_base + 64 * bitmap_line, bits.data(), bits.size());
    uint64_t ring_addr = l.ring_base + 128 + 64 * ring_line;
    bitmap_line += bitmap_lines;
    ring_line += ring_lines;

    uint32_t words[4];
    near.peek(l.ring_base + 16 * c, reinterpret_cast<uint8_t*>(words), 16);
    uint64_t head = words[0], tail = words[1], count = words[2], bump = words[3];
    TB_CHECK(bump <= slots && count <= bump && (slots == 0 || (head < slots && tail == (head + count) % slots)),
             "audit: class %u saved head %llu tail %llu count %llu bump %llu for %llu slots", c,
             (unsigned long long)head, (unsigned long long)tail, (unsigned long long)count,
             (unsigned long long)bump, (unsigned long long)slots);

    std::vector<uint8_t> in_ring(slots, 0);
    for (uint64_t n = 0; n < count; n++) {
      uint32_t index = 0;
      near.peek(ring_addr + 4 * ((head + n) % slots), reinterpret_cast<uint8_t*>(&index), 4);
      TB_CHECK(index < bump, "audit: class %u ring entry %llu holds slot %u, bump is %llu", c,
               (unsigned long long)n, index, (unsigned long long)bump);
      if (index >= slots) continue;
      TB_CHECK(!in_ring[index], "audit: class %u slot %u is in the ring twice", c, index);
      in_ring[index] = 1;
    }

    for (uint64_t i = 0; i < slots; i++) {
      bool set = (bits[i / 8] >> (i % 8)) & 1;
      bool owned = c == 0 ? frame_owner.count(i) != 0 : sector_owner.count(l.class_sector_base[c] + c * i) != 0;
      TB_CHECK(set == owned, "audit: bitmap bit of class %u slot %llu is %d, but the slot belongs to %s", c,
               (unsigned long long)i, set, owned ? "a page" : "no page");
      TB_CHECK(!(owned && in_ring[i]), "audit: class %u slot %llu is in the ring and belongs to a page", c,
               (unsigned long long)i);
      if (i < bump)
        TB_CHECK(owned || in_ring[i], "audit: class %u slot %llu is below bump %llu but neither owned nor free",
                 c, (unsigned long long)i, (unsigned long long)bump);
      else
        TB_CHECK(!owned, "audit: class %u slot %llu at or above bump %llu belongs to a page", c,
                 (unsigned long long)i, (unsigned long long)bump);
    }
  }

  uint32_t free_frames = apb_read(MTC_FREE_FRAMES);
  TB_CHECK(free_frames == l.frame_count - frame_owner.size(), "audit: FREE_FRAMES %u with %zu of %llu frames owned",
           free_frames, frame_owner.size(), (unsigned long long)l.frame_count);
  apb_write(MTC_CTRL, ctrl);
}

std::shared_ptr<PageBytes> random_page(Rng& rng) {
  auto page = std::make_shared<PageBytes>();
  for (auto& byte : *page) byte = uint8_t(rng.next());
  return page;
}

void Bench::start(bool migrate) {
  reset();
  run(2);
  program_layout();

  // Allocator save area: hand out nothing we preloaded
  const Layout& l = model.layout;
  for (unsigned c = 0; c < 8; c++) {
    uint32_t words[4] = {0, 0, 0, c == 0 ? frames_used : slots_used[c]};
    near.poke(l.ring_base + 16 * c, reinterpret_cast<const uint8_t*>(words), 16);
  }
  reserve_bitmap();
  uint32_t status = command(MTC_OP_RESTORE);
  TB_CHECK(!(status & MTC_CMD_STATUS_ERROR), "RESTORE ended with an error (CMD_STATUS %#x)", status);
  enable(true, migrate);
}

// Bits 0 to k-1 of each class bitmap are set for the preloaded slots
void Bench::reserve_bitmap() {
  const Layout& l = model.layout;
  uint64_t line = 0;
  for (unsigned c = 0; c < 8; c++) {
    uint64_t slots = c == 0 ? l.frame_count : l.class_slot_count[c];
    uint64_t lines = (slots + 511) / 512;
    uint64_t used = c == 0 ? frames_used : slots_used[c];
    std::vector<uint8_t> bits(lines * 64, 0);
    for (uint64_t i = 0; i < used; i++) bits[i / 8] |= uint8_t(1u << (i % 8));
    if (lines) near.poke(l.bitmap_base + 64 * line, bits.data(), bits.size());
    line += lines;
  }
}

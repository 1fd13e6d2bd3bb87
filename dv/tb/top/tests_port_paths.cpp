#include "mtc_regs.h"
#include "races.h"

static_assert(__BYTE_ORDER__ == __ORDER_LITTLE_ENDIAN__, "port fields are accessed as little-endian bytes");

namespace {

enum Channel : unsigned {
  kHostAw, kHostW, kHostB, kHostAr, kHostR,
  kNearAw, kNearW, kNearB, kNearAr, kNearR,
  kFarAw, kFarW, kFarB, kFarAr, kFarR,
  kApb,
  kChannels
};

const char* const kChannelNames[kChannels] = {"host AW", "host W", "host B", "host AR", "host R",
                                              "near AW", "near W", "near B", "near AR", "near R",
                                              "far AW",  "far W",  "far B",  "far AR",  "far R",
                                              "APB"};

// Host, near, far and APB
constexpr unsigned kInterfaces = 4;
const char* const kInterfaceNames[kInterfaces] = {"host", "near", "far", "APB"};
unsigned interface_of(unsigned channel) { return channel == kApb ? 3 : channel / 5; }

struct Field {
  const char* name;
  uint8_t* bytes;
  unsigned size;
  unsigned width;
  unsigned channel;
};

template <typename T>
Field field(const char* name, T& port, unsigned width, unsigned channel = kChannels) {
  return Field{name, reinterpret_cast<uint8_t*>(&port), unsigned(sizeof(T)), width, channel};
}

template <std::size_t N>
Field field(const char* name, VlWide<N>& port, unsigned width, unsigned channel = kChannels) {
  return Field{name, reinterpret_cast<uint8_t*>(port.data()), unsigned(4 * N), width, channel};
}

// Storage Verilator picks for a port of this width
unsigned storage_bytes(unsigned width) {
  if (width <= 8) return 1;
  if (width <= 16) return 2;
  if (width <= 32) return 4;
  if (width <= 64) return 8;
  return 4 * ((width + 31) / 32);
}

uint8_t top_mask(const Field& f, unsigned byte) {
  unsigned low = 8 * byte;
  if (low + 8 <= f.width) return 0xff;
  return low >= f.width ? 0 : uint8_t((1u << (f.width - low)) - 1);
}

std::string hex_value(const uint8_t* bytes, const Field& f) {
  unsigned used = (f.width + 7) / 8;
  std::string text = "0x";
  char digits[3];
  bool leading = true;
  for (unsigned i = used; i-- > 0;) {
    if (leading && bytes[i] == 0 && i > 0) continue;
    snprintf(digits, sizeof digits, leading ? "%x" : "%02x", bytes[i]);
    text += digits;
    leading = false;
  }
  if (text.size() > 20) text = text.substr(0, 10) + "..." + text.substr(text.size() - 8);
  return text;
}

#define PORT_IN(port, width, channel) field(#port, top->port, width, channel)
#define PORT_OUT(port, width) field(#port, top->port, width)

std::vector<Field> input_fields(Vmtc_top* top) {
  return {
      PORT_IN(host_awid_i, 8, kHostAw),    PORT_IN(host_awaddr_i, 39, kHostAw), PORT_IN(host_awlen_i, 8, kHostAw),
      PORT_IN(host_awsize_i, 3, kHostAw),  PORT_IN(host_awburst_i, 2, kHostAw), PORT_IN(host_awlock_i, 1, kHostAw),
      PORT_IN(host_awcache_i, 4, kHostAw), PORT_IN(host_awprot_i, 3, kHostAw),  PORT_IN(host_awqos_i, 4, kHostAw),
      PORT_IN(host_awvalid_i, 1, kHostAw), PORT_IN(host_wdata_i, 512, kHostW),  PORT_IN(host_wstrb_i, 64, kHostW),
      PORT_IN(host_wlast_i, 1, kHostW),    PORT_IN(host_wvalid_i, 1, kHostW),   PORT_IN(host_bready_i, 1, kHostB),
      PORT_IN(host_arid_i, 8, kHostAr),    PORT_IN(host_araddr_i, 39, kHostAr), PORT_IN(host_arlen_i, 8, kHostAr),
      PORT_IN(host_arsize_i, 3, kHostAr),  PORT_IN(host_arburst_i, 2, kHostAr), PORT_IN(host_arlock_i, 1, kHostAr),
      PORT_IN(host_arcache_i, 4, kHostAr), PORT_IN(host_arprot_i, 3, kHostAr),  PORT_IN(host_arqos_i, 4, kHostAr),
      PORT_IN(host_arvalid_i, 1, kHostAr), PORT_IN(host_rready_i, 1, kHostR),

      PORT_IN(near_awready_i, 1, kNearAw), PORT_IN(near_wready_i, 1, kNearW),   PORT_IN(near_bid_i, 8, kNearB),
      PORT_IN(near_bresp_i, 2, kNearB),    PORT_IN(near_bvalid_i, 1, kNearB),   PORT_IN(near_arready_i, 1, kNearAr),
      PORT_IN(near_rid_i, 8, kNearR),      PORT_IN(near_rdata_i, 512, kNearR),  PORT_IN(near_rresp_i, 2, kNearR),
      PORT_IN(near_rlast_i, 1, kNearR),    PORT_IN(near_rvalid_i, 1, kNearR),

      PORT_IN(far_awready_i, 1, kFarAw),   PORT_IN(far_wready_i, 1, kFarW),     PORT_IN(far_bid_i, 4, kFarB),
      PORT_IN(far_bresp_i, 2, kFarB),      PORT_IN(far_bvalid_i, 1, kFarB),     PORT_IN(far_arready_i, 1, kFarAr),
      PORT_IN(far_rid_i, 4, kFarR),        PORT_IN(far_rdata_i, 256, kFarR),    PORT_IN(far_rresp_i, 2, kFarR),
      PORT_IN(far_rlast_i, 1, kFarR),      PORT_IN(far_rvalid_i, 1, kFarR),

      PORT_IN(apb_psel_i, 1, kApb),        PORT_IN(apb_penable_i, 1, kApb),     PORT_IN(apb_pwrite_i, 1, kApb),
      PORT_IN(apb_paddr_i, 12, kApb),      PORT_IN(apb_pwdata_i, 32, kApb),     PORT_IN(apb_pstrb_i, 4, kApb),
  };
}

std::vector<Field> output_fields(Vmtc_top* top) {
  return {
      PORT_OUT(host_awready_o, 1), PORT_OUT(host_wready_o, 1),  PORT_OUT(host_bid_o, 8),
      PORT_OUT(host_bresp_o, 2),   PORT_OUT(host_bvalid_o, 1),  PORT_OUT(host_arready_o, 1),
      PORT_OUT(host_rid_o, 8),     PORT_OUT(host_rdata_o, 512), PORT_OUT(host_rresp_o, 2),
      PORT_OUT(host_rlast_o, 1),   PORT_OUT(host_ruser_o, 1),   PORT_OUT(host_rvalid_o, 1),

      PORT_OUT(near_awid_o, 8),    PORT_OUT(near_awaddr_o, 37), PORT_OUT(near_awlen_o, 8),
      PORT_OUT(near_awsize_o, 3),  PORT_OUT(near_awburst_o, 2), PORT_OUT(near_awvalid_o, 1),
      PORT_OUT(near_wdata_o, 512), PORT_OUT(near_wstrb_o, 64),  PORT_OUT(near_wlast_o, 1),
      PORT_OUT(near_wvalid_o, 1),  PORT_OUT(near_bready_o, 1),  PORT_OUT(near_arid_o, 8),
      PORT_OUT(near_araddr_o, 37), PORT_OUT(near_arlen_o, 8),   PORT_OUT(near_arsize_o, 3),
      PORT_OUT(near_arburst_o, 2), PORT_OUT(near_arvalid_o, 1), PORT_OUT(near_rready_o, 1),

      PORT_OUT(far_awid_o, 4),     PORT_OUT(far_awaddr_o, 38),  PORT_OUT(far_awlen_o, 8),
      PORT_OUT(far_awsize_o, 3),   PORT_OUT(far_awburst_o, 2),  PORT_OUT(far_awvalid_o, 1),
      PORT_OUT(far_wdata_o, 256),  PORT_OUT(far_wstrb_o, 32),   PORT_OUT(far_wlast_o, 1),
      PORT_OUT(far_wvalid_o, 1),   PORT_OUT(far_bready_o, 1),   PORT_OUT(far_arid_o, 4),
      PORT_OUT(far_araddr_o, 38),  PORT_OUT(far_arlen_o, 8),    PORT_OUT(far_arsize_o, 3),
      PORT_OUT(far_arburst_o, 2),  PORT_OUT(far_arvalid_o, 1),  PORT_OUT(far_rready_o, 1),

      PORT_OUT(apb_prdata_o, 32),  PORT_OUT(apb_pready_o, 1),   PORT_OUT(apb_pslverr_o, 1),
      PORT_OUT(irq_o, 1),
  };
}

#undef PORT_IN
#undef PORT_OUT

// AWs accepted on a master port whose last W beat is still to go
struct OwedData {
  unsigned bursts = 0;
  void update(bool aw_fire, bool w_fire, bool w_last) {
    bursts += aw_fire;
    if (w_fire && w_last) bursts--;
  }
};

class PathProbe {
 public:
  PathProbe(Bench& bench, unsigned active_percent, unsigned idle_percent)
      : bench_(bench),
        top_(bench.top),
        rng_(bench.seed * 101 + 7),
        active_percent_(active_percent),
        idle_percent_(idle_percent),
        inputs_(input_fields(bench.top)),
        outputs_(output_fields(bench.top)),
        input_stats_(inputs_.size()) {
    for (auto* list : {&inputs_, &outputs_})
      for (auto& f : *list)
        TB_CHECK(storage_bytes(f.width) == f.size, "port table: %s is %u bits in %u bytes of storage", f.name,
                 f.width, f.size);
    for (auto& f : outputs_) record_size_ += f.size;
    record_.resize(record_size_);
    current_.resize(record_size_);
  }

  struct Path {
    uint64_t first_cycle = 0;
    uint64_t probes = 0;
    std::string first_change;
  };

  struct InputStats {
    uint64_t probes = 0, active = 0, inverted = 0, random = 0;
  };

  bool enabled = true;
  uint64_t cycles_probed = 0;
  uint64_t digest = 0xcbf29ce484222325ULL;
  uint64_t channel_probes[kChannels] = {};
  uint64_t idle_probes[kInterfaces] = {};
  std::map<std::pair<unsigned, unsigned>, Path> paths;

  const std::vector<Field>& inputs() const { return inputs_; }
  const std::vector<Field>& outputs() const { return outputs_; }
  const InputStats& stats(unsigned input) const { return input_stats_[input]; }

  // Runs from the bench's per-cycle hook, after the inputs for the coming edge are driven and sampled
  void cycle() {
    bool active[kChannels];
    channel_state(active);
    if (enabled) probe(active);
    track(active);
  }

 private:
  void channel_state(bool* active) const {
    Vmtc_top* t = top_;
    active[kHostAw] = t->host_awvalid_i;
    active[kHostW] = t->host_wvalid_i;
    active[kHostB] = t->host_bvalid_o;
    active[kHostAr] = t->host_arvalid_i;
    active[kHostR] = t->host_rvalid_o;
    active[kNearAw] = t->near_awvalid_o;
    active[kNearW] = t->near_wvalid_o || t->near_awvalid_o || near_owed_.bursts;
    active[kNearB] = t->near_bvalid_i;
    active[kNearAr] = t->near_arvalid_o;
    active[kNearR] = t->near_rvalid_i;
    active[kFarAw] = t->far_awvalid_o;
    active[kFarW] = t->far_wvalid_o || t->far_awvalid_o || far_owed_.bursts;
    active[kFarB] = t->far_bvalid_i;
    active[kFarAr] = t->far_arvalid_o;
    active[kFarR] = t->far_rvalid_i;
    active[kApb] = t->apb_psel_i;
  }

  // Every output of every cycle goes into the digest, so runs with and without probes can be compared
  void track(const bool* active) {
    Vmtc_top* t = top_;
    snapshot(current_);
    for (uint8_t byte : current_) digest = (digest ^ byte) * 0x100000001b3ULL;
    near_owed_.update(t->near_awvalid_o && t->near_awready_i, t->near_wvalid_o && t->near_wready_i, t->near_wlast_o);
    far_owed_.update(t->far_awvalid_o && t->far_awready_i, t->far_wvalid_o && t->far_wready_i, t->far_wlast_o);
    if (!enabled) return;
    for (unsigned c = 0; c < kChannels; c++) channel_probes[c] += active[c];
    bool busy[kInterfaces] = {};
    for (unsigned c = 0; c < kChannels; c++) busy[interface_of(c)] |= active[c];
    for (unsigned i = 0; i < kInterfaces; i++) idle_probes[i] += !busy[i];
  }

  void snapshot(std::vector<uint8_t>& into) const {
    size_t at = 0;
    for (auto& f : outputs_) {
      memcpy(into.data() + at, f.bytes, f.size);
      at += f.size;
    }
  }

  void probe(const bool* active) {
    cycles_probed++;
    snapshot(record_);

    // Immediate assertions inside the block may object to the illegal input values a probe drives
    bool asserts = bench_.context->assertOn();
    bench_.context->assertOn(false);

    for (unsigned n = 0; n < inputs_.size(); n++) {
      const Field& in = inputs_[n];
      bool on = active[in.channel];
      if (!rng_.chance(on ? active_percent_ : idle_percent_)) continue;

      uint8_t saved[64], changed[64];
      memcpy(saved, in.bytes, in.size);
      bool invert = rng_.chance(50);
      for (;;) {
        for (unsigned b = 0; b < in.size; b++)
          changed[b] = uint8_t((invert ? ~saved[b] : rng_.next()) & top_mask(in, b));
        if (memcmp(changed, saved, in.size)) break;
      }

      memcpy(in.bytes, changed, in.size);
      top_->eval();
      snapshot(current_);
      if (current_ != record_) note_paths(n, saved, changed);

      memcpy(in.bytes, saved, in.size);
      top_->eval();
      snapshot(current_);
      if (current_ != record_) {
        bench_.context->assertOn(asserts);
        size_t at = 0;
        for (auto& out : outputs_) {
          TB_CHECK(!memcmp(current_.data() + at, record_.data() + at, out.size),
                   "port probe: %s stays at %s after %s was restored, the simulation is disturbed", out.name,
                   hex_value(current_.data() + at, out).c_str(), in.name);
          at += out.size;
        }
      }

      InputStats& s = input_stats_[n];
      s.probes++;
      s.active += on;
      s.inverted += invert;
      s.random += !invert;
    }
    bench_.context->assertOn(asserts);
  }

  void note_paths(unsigned input, const uint8_t* before, const uint8_t* after) {
    const Field& in = inputs_[input];
    size_t at = 0;
    for (unsigned n = 0; n < outputs_.size(); n++) {
      const Field& out = outputs_[n];
      const uint8_t* was = record_.data() + at;
      const uint8_t* now = current_.data() + at;
      at += out.size;
      if (!memcmp(was, now, out.size)) continue;
      Path& path = paths[{input, n}];
      if (path.probes++ == 0) {
        path.first_cycle = bench_.cycle;
        path.first_change = std::string(in.name) + " " + hex_value(before, in) + " -> " + hex_value(after, in) +
                            " moves " + out.name + " " + hex_value(was, out) + " -> " + hex_value(now, out);
        tb_note("port_paths: combinational path %s -> %s at cycle %llu (%s)", in.name, out.name,
                (unsigned long long)bench_.cycle, path.first_change.c_str());
      }
    }
  }

  Bench& bench_;
  Vmtc_top* top_;
  Rng rng_;
  unsigned active_percent_, idle_percent_;
  std::vector<Field> inputs_, outputs_;
  std::vector<InputStats> input_stats_;
  size_t record_size_ = 0;
  std::vector<uint8_t> record_, current_;
  OwedData near_owed_, far_owed_;
};

const uint32_t kReadRegisters[] = {MTC_ID,         MTC_STATUS,   MTC_FREE_FRAMES, MTC_CMD_STATUS,
                                   MTC_IRQ_STATUS, MTC_LOG_HEAD, MTC_LOG_OVERFLOW, MTC_PAGE_COUNT};

// Host traffic in batches, with register accesses and changing backpressure while each batch drains. Every
// round restarts the sweep just ahead of the cold pages, because a full turn over the table takes tens of
// thousands of cycles.
void busy_traffic(Bench& bench, const std::vector<uint64_t>& hot, const std::vector<uint64_t>& cold,
                  uint64_t sweep_start, unsigned rounds) {
  TrafficOptions options;
  options.write_percent = 45;
  options.ids = 16;
  TrafficOptions cold_options = options;
  cold_options.write_percent = 0;
  for (unsigned round = 0; round < rounds; round++) {
    bench.near.config.ready_percent = round % 3 == 2 ? 50 : 90;
    bench.near.config.write_ready_always = round % 4 == 1;
    bench.far.config.ready_percent = round % 2 ? 30 : 90;
    bench.host.config.rready_percent = round % 3 == 1 ? 40 : 85;
    bench.host.config.bready_percent = round % 3 == 1 ? 40 : 85;
    bench.apb_write(MTC_SWEEP_START, uint32_t(sweep_start));
    bench.enable(true, false);
    bench.enable(true, true);

    unsigned batch = 20 + bench.rng.below(40);
    for (unsigned i = 0; i < batch; i++) {
      bool to_cold = bench.rng.chance(10);
      auto& list = to_cold ? cold : hot;
      bench.host.push(random_txn(bench.rng, list[bench.rng.below(unsigned(list.size()))],
                                 to_cold ? cold_options : options));
    }

    uint64_t start = bench.cycle;
    while (!bench.host.idle()) {
      TB_CHECK(bench.cycle - start < 400000, "round %u: host traffic did not drain", round);
      unsigned pick = bench.rng.below(16);
      if (pick < 8)
        bench.apb_read(kReadRegisters[pick]);
      else if (pick < 12)
        bench.apb_read(MTC_COUNTER(bench.rng.below(MTC_COUNTERS)));
      else if (pick == 12)
        bench.apb_write(MTC_SWEEP_INTERVAL, 1);
      else
        bench.run(1 + bench.rng.below(40));
    }
    bench.model.check_settled();
    bench.run(bench.rng.below(1500));
  }
}

}  // namespace

// During mixed traffic every input of the host, near, far and APB ports is changed between clock edges, one at a
// time, and no output may follow it before the next edge
TOP_TEST(port_paths) {
  // Five pages to each of the crowded cache sets
  Layout& l = bench.model.layout;
  l.page_count = 4160;
  l.frame_count = 128;
  bench.clear_table();

  // Hot NEAR pages for the host, cold ones for the sweep
  std::vector<uint64_t> pages;
  auto contents = far_contents(80);
  for (unsigned page = 0; page < 24; page++) {
    bench.preload_near(page, contents[16 + page]);
    pages.push_back(page);
  }
  std::vector<uint64_t> cold;
  for (unsigned page = 100; page < 148; page++) {
    if (page < 140)
      bench.preload_near(page, contents[page - 60]);
    else
      bench.preload_near(page, page < 144 ? std::make_shared<PageBytes>() : random_page(bench.rng));
    cold.push_back(page);
  }

  // Referenced FAR pages just ahead of the cold ones, left to the sweep to promote
  const uint64_t sweep_start = 92;
  for (unsigned page = sweep_start; page < 100; page++) {
    bench.preload_far(page, contents[page - sweep_start]);
    mark_referenced(bench, page);
  }

  // ZERO pages in the crowded sets and FAR pages for the host
  for (uint64_t way = 0; way < 5; way++)
    for (uint64_t set = 40; set < 48; set++) {
      bench.preload_zero(set + 1024 * way);
      pages.push_back(set + 1024 * way);
    }
  for (unsigned i = 0; i < 16; i++) {
    bench.preload_far(64 + i, contents[i], i % 3 == 0);
    pages.push_back(64 + i);
  }

  PathProbe probe(bench, unsigned(bench.args.num("active_percent", 100)),
                  unsigned(bench.args.num("idle_percent", 10)));
  probe.enabled = bench.args.num("probe", 1) != 0;
  bench.on_cycle = [&] { probe.cycle(); };
  uint64_t background_reads = 0, near_writes_by_source[4] = {};
  bench.far.on_ar = [&](uint8_t id, uint64_t, unsigned) { background_reads += (id >> 2) & 1; };
  bench.near.on_aw = [&](uint8_t id, uint64_t, unsigned) { near_writes_by_source[id >> 6]++; };
  bench.start(true);

  // Demotions below 100 free frames and background promotions above 40, first with register traffic only
  bench.apb_write(MTC_LOW_WATERMARK, 100);
  bench.apb_write(MTC_HIGH_WATERMARK, 40);
  bench.apb_write(MTC_SWEEP_INTERVAL, 1);
  bench.apb_write(MTC_BW_BYTES, 0x10000);
  bench.apb_write(MTC_BW_BURST, 0x10000);
  uint64_t quiet_end = bench.cycle + 4000;
  while (bench.cycle < quiet_end) {
    bench.apb_read(kReadRegisters[bench.rng.below(8)]);
    bench.run(bench.rng.below(60));
  }
  busy_traffic(bench, pages, cold, sweep_start, unsigned(bench.args.num("rounds", 60)));

  bench.on_cycle = nullptr;
  bench.far.on_ar = nullptr;
  bench.near.on_aw = nullptr;
  bench.enable(true, false);
  bench.run(20000);
  auto counters = bench.read_counters();
  tb_note("port_paths: PROMOTION %u DEMOTION %u ZERO_PAGE %u INCOMPRESSIBLE %u ABORT %u, %llu far reads of "
          "background promotions, near AR %llu AW %llu (%llu W with their AW, %llu metadata, %llu host, %llu "
          "allocator, %llu migration), far AR %llu AW %llu",
          counters[MTC_CNT_PROMOTION], counters[MTC_CNT_DEMOTION], counters[MTC_CNT_ZERO_PAGE],
          counters[MTC_CNT_INCOMPRESSIBLE], counters[MTC_CNT_ABORT], (unsigned long long)background_reads,
          (unsigned long long)bench.near.stats.reads, (unsigned long long)bench.near.stats.writes,
          (unsigned long long)bench.near.stats.w_with_aw, (unsigned long long)near_writes_by_source[0],
          (unsigned long long)near_writes_by_source[1], (unsigned long long)near_writes_by_source[2],
          (unsigned long long)near_writes_by_source[3], (unsigned long long)bench.far.stats.reads,
          (unsigned long long)bench.far.stats.writes);
  tb_note("port_paths: output digest %016llx over %llu cycles", (unsigned long long)probe.digest,
          (unsigned long long)bench.cycle);
  TB_CHECK(counters[MTC_CNT_DEMOTION] > 0 && background_reads > 0 && near_writes_by_source[0] > 0 &&
               near_writes_by_source[2] > 0,
           "the run had %u demotions, %llu background far reads, %llu metadata and %llu allocator writes",
           counters[MTC_CNT_DEMOTION], (unsigned long long)background_reads,
           (unsigned long long)near_writes_by_source[0], (unsigned long long)near_writes_by_source[2]);
  print_stats(bench, "port_paths");
  bench.audit();
  if (!probe.enabled) return;

  // Probe counts
  tb_note("port_paths: %llu cycles probed", (unsigned long long)probe.cycles_probed);
  for (unsigned c = 0; c < kChannels; c++)
    tb_note("port_paths: %-8s active in %llu probed cycles", kChannelNames[c],
            (unsigned long long)probe.channel_probes[c]);
  for (unsigned i = 0; i < kInterfaces; i++)
    tb_note("port_paths: %-8s idle in %llu probed cycles", kInterfaceNames[i],
            (unsigned long long)probe.idle_probes[i]);
  unsigned minimum = unsigned(bench.args.num("min_active", 50));
  std::vector<std::string> thin;
  for (unsigned i = 0; i < kInterfaces; i++)
    if (probe.idle_probes[i] < minimum) thin.push_back(std::string(kInterfaceNames[i]) + " idle");
  for (unsigned n = 0; n < probe.inputs().size(); n++) {
    auto& s = probe.stats(n);
    tb_note("port_paths: %-16s %7llu probes, %7llu with %s active, %6llu inverted, %6llu random",
            probe.inputs()[n].name, (unsigned long long)s.probes, (unsigned long long)s.active,
            kChannelNames[probe.inputs()[n].channel], (unsigned long long)s.inverted, (unsigned long long)s.random);
    if (s.active < minimum) thin.push_back(probe.inputs()[n].name);
  }

  // Paths found
  std::string found;
  for (auto& [key, path] : probe.paths) {
    const char* in = probe.inputs()[key.first].name;
    const char* out = probe.outputs()[key.second].name;
    tb_note("port_paths: path %s -> %s, first at cycle %llu (%s), seen in %llu of %llu probes of the input", in, out,
            (unsigned long long)path.first_cycle, path.first_change.c_str(), (unsigned long long)path.probes,
            (unsigned long long)probe.stats(key.first).probes);
    found += std::string(found.empty() ? "" : ", ") + in + " -> " + out;
  }

  std::string problems;
  if (!thin.empty()) {
    problems += "probed fewer than " + std::to_string(minimum) + " times with the channel active:";
    for (auto& name : thin) problems += " " + name;
  }
  if (!probe.paths.empty()) {
    if (!problems.empty()) problems += "; ";
    problems += std::to_string(probe.paths.size()) + " combinational input to output paths: " + found;
  }
  TB_CHECK(problems.empty(), "port_paths: %s", problems.c_str());
}

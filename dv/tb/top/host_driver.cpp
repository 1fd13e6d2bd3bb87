#include "host_driver.h"

#include <algorithm>

#include "Vmtc_top.h"

unsigned HostTxn::first_line() const { return line_of(beats.front().addr); }

unsigned HostTxn::last_line() const {
  unsigned last = 0;
  for (auto& beat : beats) last = std::max(last, line_of(beat.addr));
  return last;
}

std::vector<unsigned> HostTxn::lines() const {
  std::vector<unsigned> touched;
  for (auto& beat : beats) {
    unsigned line = line_of(beat.addr);
    if (std::find(touched.begin(), touched.end(), line) == touched.end()) touched.push_back(line);
  }
  return touched;
}

unsigned HostTxn::poisoned_beats() const {
  unsigned count = 0;
  for (auto p : rpoison) count += p;
  return count;
}

void build_beats(HostTxn& txn) {
  uint64_t bytes = 1ULL << txn.size;
  uint64_t count = txn.len + 1;
  uint64_t start = txn.addr;
  uint64_t aligned = start & ~(bytes - 1);
  uint64_t wrap_size = bytes * count;
  uint64_t wrap_low = start & ~(wrap_size - 1);
  txn.beats.clear();
  uint64_t address = start;
  for (uint64_t n = 0; n < count; n++) {
    BeatLanes beat;
    uint64_t beat_aligned = address & ~(bytes - 1);
    beat.low = unsigned(address & 63);
    beat.high = unsigned((beat_aligned & 63) + bytes - 1);
    beat.addr = address;
    txn.beats.push_back(beat);
    if (txn.burst == kFixed) continue;
    address = (n == 0 ? aligned : beat_aligned) + bytes;
    if (txn.burst == kWrap && address >= wrap_low + wrap_size) address = wrap_low;
  }
  for (auto& beat : txn.beats)
    TB_CHECK((beat.addr >> 12) == (start >> 12), "testbench built a burst at %#llx that crosses 4 KiB",
             (unsigned long long)start);
}

HostTxnPtr make_read(uint8_t id, uint64_t addr, unsigned len, unsigned size, unsigned burst) {
  auto txn = std::make_shared<HostTxn>();
  txn->id = id;
  txn->addr = addr;
  txn->len = len;
  txn->size = size;
  txn->burst = burst;
  build_beats(*txn);
  return txn;
}

HostTxnPtr make_write(uint8_t id, uint64_t addr, unsigned len, unsigned size, unsigned burst, Rng& rng,
                      bool full_strobes) {
  auto txn = make_read(id, addr, len, size, burst);
  txn->write = true;
  for (auto& beat : txn->beats) {
    Line data;
    for (auto& byte : data) byte = uint8_t(rng.next());
    uint64_t strobe = 0;
    for (unsigned lane = beat.low; lane <= beat.high; lane++)
      if (full_strobes || rng.chance(75)) strobe |= 1ULL << lane;
    txn->wdata.push_back(data);
    txn->wstrb.push_back(strobe);
  }
  return txn;
}

void HostDriver::push(const HostTxnPtr& txn) {
  txn->seq = next_seq_++;
  if (txn->write)
    writes_pending_.push_back(txn);
  else
    reads_pending_.push_back(txn);
}

void HostDriver::reset() {
  reads_pending_.clear();
  writes_pending_.clear();
  ar_.reset();
  aw_.reset();
  w_queue_.clear();
  reads_by_id_.clear();
  writes_by_id_.clear();
  reads_out_ = writes_out_ = 0;
  r_current_.reset();
  ar_fire_ = aw_fire_ = w_fire_ = r_fire_ = b_fire_ = false;
  top_->host_arvalid_i = 0;
  top_->host_awvalid_i = 0;
  top_->host_wvalid_i = 0;
  top_->host_rready_i = 0;
  top_->host_bready_i = 0;
}

void HostDriver::sample() {
  ar_fire_ = top_->host_arvalid_i && top_->host_arready_o;
  aw_fire_ = top_->host_awvalid_i && top_->host_awready_o;
  w_fire_ = top_->host_wvalid_i && top_->host_wready_o;
  r_fire_ = top_->host_rvalid_o && top_->host_rready_i;
  b_fire_ = top_->host_bvalid_o && top_->host_bready_i;
  if (r_fire_) {
    s_rid_ = top_->host_rid_o;
    s_rresp_ = top_->host_rresp_o;
    s_rlast_ = top_->host_rlast_o;
    s_ruser_ = top_->host_ruser_o;
    memcpy(s_rdata_.data(), top_->host_rdata_o.data(), 64);
  }
  if (b_fire_) {
    s_bid_ = top_->host_bid_o;
    s_bresp_ = top_->host_bresp_o;
  }
}

void HostDriver::drive() {
  uint64_t now = tb_cycle();

  // Address handshakes
  if (ar_fire_) {
    ar_->accept_cycle = now - 1;
    ar_->accepted = true;
    reads_by_id_[ar_->id].push_back(ar_);
    reads_out_++;
    if (observer) observer->read_accepted(*ar_);
    ar_.reset();
    last_progress = now;
  }
  if (aw_fire_) {
    aw_->accept_cycle = now - 1;
    aw_->accepted = true;
    writes_by_id_[aw_->id].push_back(aw_);
    writes_out_++;
    if (observer) observer->write_accepted(*aw_);
    aw_.reset();
    last_progress = now;
  }
  if (w_fire_) {
    auto& txn = *w_queue_.front();
    txn.beats_sent++;
    write_beats++;
    if (txn.beats_sent == txn.len + 1) w_queue_.pop_front();
    last_progress = now;
  }

  // Read data
  if (r_fire_) {
    last_progress = now;
    read_beats++;
    auto found = reads_by_id_.find(s_rid_);
    TB_CHECK(found != reads_by_id_.end() && !found->second.empty(), "host R: beat with ID %#x and no read outstanding",
             s_rid_);
    auto txn = found->second.front();
    TB_CHECK(!r_current_ || r_current_ == txn, "host R: ID %#x interleaved into the burst of ID %#x", s_rid_,
             r_current_ ? r_current_->id : 0);
    unsigned beat = txn->beats_seen;
    if (beat == 0) txn->first_cycle = now - 1;
    TB_CHECK(s_rlast_ == (beat == txn->len), "host R: ID %#x RLAST %u on beat %u of %u", s_rid_, s_rlast_, beat,
             txn->len + 1);
    txn->rdata.push_back(s_rdata_);
    txn->rresp.push_back(uint8_t(s_rresp_));
    txn->rpoison.push_back(uint8_t(s_ruser_));
    txn->beats_seen++;
    r_current_ = txn;
    if (observer) observer->read_beat(*txn, beat);
    if (s_rlast_) {
      found->second.pop_front();
      reads_out_--;
      r_current_.reset();
      txn->done = true;
      txn->done_cycle = now - 1;
      reads_done++;
      if (txn->on_done) txn->on_done(*txn);
    }
  }

  // Write responses
  if (b_fire_) {
    last_progress = now;
    auto found = writes_by_id_.find(s_bid_);
    TB_CHECK(found != writes_by_id_.end() && !found->second.empty(), "host B: ID %#x with no write outstanding",
             s_bid_);
    auto txn = found->second.front();
    TB_CHECK(txn->beats_sent == txn->len + 1, "host B: ID %#x answered before its last W beat", s_bid_);
    found->second.pop_front();
    writes_out_--;
    txn->bresp = s_bresp_;
    txn->done = true;
    txn->done_cycle = now - 1;
    writes_done++;
    if (observer) observer->write_done(*txn);
    if (txn->on_done) txn->on_done(*txn);
  }

  // Next read address
  if (!ar_ && !reads_pending_.empty() && reads_out_ < config.max_reads && rng_.chance(config.valid_percent)) {
    ar_ = reads_pending_.front();
    reads_pending_.pop_front();
  }
  top_->host_arvalid_i = ar_ != nullptr;
  if (ar_) {
    top_->host_arid_i = ar_->id;
    top_->host_araddr_i = ar_->addr;
    top_->host_arlen_i = ar_->len;
    top_->host_arsize_i = ar_->size;
    top_->host_arburst_i = ar_->burst;
    top_->host_arlock_i = 0;
    top_->host_arcache_i = 0;
    top_->host_arprot_i = 0;
    top_->host_arqos_i = 0;
  }

  // Next write address, its data follows in AW order
  if (!aw_ && !writes_pending_.empty() && writes_out_ < config.max_writes && w_queue_.size() < config.max_w_ahead &&
      rng_.chance(config.valid_percent)) {
    aw_ = writes_pending_.front();
    writes_pending_.pop_front();
    w_queue_.push_back(aw_);
  }
  top_->host_awvalid_i = aw_ != nullptr;
  if (aw_) {
    top_->host_awid_i = aw_->id;
    top_->host_awaddr_i = aw_->addr;
    top_->host_awlen_i = aw_->len;
    top_->host_awsize_i = aw_->size;
    top_->host_awburst_i = aw_->burst;
    top_->host_awlock_i = 0;
    top_->host_awcache_i = 0;
    top_->host_awprot_i = 0;
    top_->host_awqos_i = 0;
  }

  bool hold_w = top_->host_wvalid_i && !w_fire_;
  if (!hold_w) {
    top_->host_wvalid_i = 0;
    if (!w_queue_.empty() && !config.withhold_w && rng_.chance(config.valid_percent)) {
      auto& txn = *w_queue_.front();
      unsigned beat = txn.beats_sent;
      memcpy(top_->host_wdata_i.data(), txn.wdata[beat].data(), 64);
      top_->host_wstrb_i = txn.wstrb[beat];
      top_->host_wlast_i = beat == txn.len;
      top_->host_wvalid_i = 1;
    }
  }

  top_->host_rready_i = rng_.chance(config.rready_percent);
  top_->host_bready_i = rng_.chance(config.bready_percent);
}

// AXI4 host master with random backpressure and per-ID order checks
#pragma once

#include <deque>

#include "tb.h"

class Vmtc_top;

struct BeatLanes {
  uint64_t addr;  // address of the beat's first active byte
  unsigned low, high;  // active byte lanes, inclusive
};

struct HostTxn {
  bool write = false;
  uint8_t id = 0;
  uint64_t addr = 0;
  unsigned len = 0, size = 6, burst = kIncr;
  std::vector<BeatLanes> beats;
  std::vector<Line> wdata;
  std::vector<uint64_t> wstrb;

  uint64_t seq = 0;
  uint64_t accept_cycle = 0, first_cycle = 0, done_cycle = 0;
  std::vector<Line> rdata;
  std::vector<uint8_t> rresp, rpoison;
  unsigned bresp = 0;
  unsigned beats_sent = 0, beats_seen = 0;
  bool accepted = false, done = false;
  std::function<void(HostTxn&)> on_done;

  uint64_t page() const { return addr >> 12; }
  unsigned first_line() const;
  unsigned last_line() const;
  std::vector<unsigned> lines() const;
  unsigned poisoned_beats() const;
};

using HostTxnPtr = std::shared_ptr<HostTxn>;

// Expands the AXI address rules into per-beat lanes
void build_beats(HostTxn& txn);
HostTxnPtr make_read(uint8_t id, uint64_t addr, unsigned len, unsigned size, unsigned burst);
HostTxnPtr make_write(uint8_t id, uint64_t addr, unsigned len, unsigned size, unsigned burst, Rng& rng,
                      bool full_strobes);

struct HostObserver {
  virtual ~HostObserver() = default;
  virtual void read_accepted(HostTxn& txn) = 0;
  virtual void write_accepted(HostTxn& txn) = 0;
  virtual void read_beat(HostTxn& txn, unsigned beat) = 0;
  virtual void write_done(HostTxn& txn) = 0;
};

struct HostConfig {
  unsigned rready_percent = 80;
  unsigned bready_percent = 80;
  unsigned valid_percent = 90;
  unsigned max_reads = 64;
  unsigned max_writes = 32;
  unsigned max_w_ahead = 8;  // AWs sent whose W beats are not all sent
  bool withhold_w = false;  // no new W beat is offered while set, AWs still go out
};

class HostDriver {
 public:
  HostDriver(Vmtc_top* top, uint64_t seed) : top_(top), rng_(seed) {}

  HostConfig config;
  HostObserver* observer = nullptr;

  void push(const HostTxnPtr& txn);
  void reset();
  void sample();
  void drive();

  bool idle() const {
    return reads_pending_.empty() && writes_pending_.empty() && !ar_ && !aw_ && w_queue_.empty() && outstanding() == 0;
  }
  unsigned outstanding() const { return reads_out_ + writes_out_; }
  unsigned reads_outstanding() const { return reads_out_; }
  uint64_t last_progress = 0;
  uint64_t read_beats = 0, write_beats = 0, reads_done = 0, writes_done = 0;

 private:
  Vmtc_top* top_;
  Rng rng_;
  uint64_t next_seq_ = 1;

  std::deque<HostTxnPtr> reads_pending_, writes_pending_;
  HostTxnPtr ar_, aw_;
  std::deque<HostTxnPtr> w_queue_;
  std::map<unsigned, std::deque<HostTxnPtr>> reads_by_id_, writes_by_id_;
  unsigned reads_out_ = 0, writes_out_ = 0;
  HostTxnPtr r_current_;

  bool ar_fire_ = false, aw_fire_ = false, w_fire_ = false, r_fire_ = false, b_fire_ = false;
  unsigned s_rid_ = 0, s_rresp_ = 0, s_rlast_ = 0, s_ruser_ = 0, s_bid_ = 0, s_bresp_ = 0;
  Line s_rdata_{};
};

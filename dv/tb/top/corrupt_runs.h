// Random fault runs of the corruption tests, shared with the mixed run
#pragma once

#include <deque>
#include <functional>
#include <set>

#include "tests.h"

// One damaged copy of an entry, in the table or in one fill beat
struct EntryDamage {
  enum Kind { kSingle, kDouble, kRange } kind;
  uint64_t page;
  Entry128 bytes;
  unsigned syndrome = 0;
  bool stored = true;
  bool before_start = false;
  bool delivered = false;  // a fill beat carried it with OKAY
  bool present = false;    // still in the table at the first final flush
  bool forced = false;
  bool consumed = false;   // matched by a log entry
  unsigned reads_waiting = 0;
};

// A stream beat that always fails, or fails once
struct FarFault {
  enum Kind { kFlip, kSlverrMiddle, kSlverrLast } kind;
  uint64_t page;
  uint64_t beat_addr;
  unsigned bit = 0;
  bool persistent = true;
  unsigned hits = 0;
  unsigned logged = 0;
};

struct Logged {
  Bench::LogEntry entry;
  unsigned phase;
};

// Random corruption of entries, far beats and near responses under host traffic and the sweep
class CorruptionRun {
 public:
  explicit CorruptionRun(Bench& bench_in) : bench(bench_in), layout(bench_in.model.layout) {}

  Bench& bench;
  Layout& layout;
  bool injecting = false;
  bool trace = false;

  // Set when another fault family shares the run: its log entries are left to that family's checks
  std::function<bool(const Bench::LogEntry&)> foreign;

  // Page groups
  std::vector<uint64_t> host_slverr_pages, churn_pages, zero_pages, far_pages, far_fault_pages, entry_pages;
  std::vector<uint64_t> traffic_pool;
  std::map<uint64_t, uint64_t> frame_owner;  // random NEAR pages keep their frame for the whole run
  std::set<uint64_t> entry_page_set;

  // Ledgers
  std::vector<EntryDamage> damages;
  std::set<uint64_t> stored_damage_pages;
  std::map<uint64_t, uint64_t> armed_fill_slverr;  // table line, cycle armed
  std::map<uint64_t, unsigned> fired_fill_slverr;  // table line, fills failed
  std::vector<FarFault> far_faults;
  std::map<uint64_t, unsigned> host_slverr_by_page;
  unsigned migrate_slverr = 0;
  std::vector<Logged> log;
  std::vector<HostTxnPtr> txns;
  std::map<uint64_t, std::pair<uint8_t, uint64_t>> near_open;  // address, (ID, cycle)

  // Rates in 1/1000 per beat
  unsigned host_slverr_rate = 15, migrate_slverr_rate = 150, fill_flip_rate = 25;

  uint64_t line_of_page(uint64_t page) const { return layout.entry_addr(page) & ~63ULL; }
  uint64_t first_page_of_line(uint64_t line) const { return (line - layout.table_base) / 16; }

  void setup();
  void attach();
  void damage_entry(uint64_t page, bool before_start);
  void arm_fill_slverr();
  void traffic_round(unsigned count);
  void pop_log(unsigned phase);
  void settle();
  void check_random_phase(const std::vector<uint32_t>& counters);
  void force_present(std::vector<uint32_t>& counters);
  void read_far_faults();
  void check_totals();
  void check_quarantined();

 private:
  void near_beat(uint8_t id, uint64_t addr, std::vector<uint8_t>& data, unsigned& resp);
  void far_beat(uint64_t addr, std::vector<uint8_t>& data, unsigned& resp);
  unsigned waiting_reads(uint64_t page) const;
};

// One write burst that the memory answered with an error
struct FailedBurst {
  uint8_t id;
  uint64_t addr;
  unsigned len;
  unsigned resp;
  bool land;
  uint64_t last_beat_cycle;
  uint64_t b_cycle = 0;
  uint64_t page = 0;  // host bursts only
};

// Write-response errors on every kind of near and far write, under host traffic and the sweep
class WriteRespRun {
 public:
  explicit WriteRespRun(Bench& bench_in) : bench(bench_in), layout(bench_in.model.layout) {}

  Bench& bench;
  Layout& layout;
  bool injecting = false;
  bool arm_frame = false;  // fail the next frame write even while not injecting
  bool trace = false;
  uint64_t page_offset = 0;
  bool clear_first = true;
  std::function<bool(const Bench::LogEntry&)> foreign;
  std::function<bool(uint8_t id)> frame_may_fail;

  std::vector<uint64_t> host_pages, churn_pages, zero_pages, far_pages, pool;
  std::set<uint64_t> host_page_set, job_pages, zero_page_set;
  std::map<uint64_t, uint64_t> frame_owner;

  // Rates in 1/1000 per burst
  unsigned host_rate = 30, frame_rate = 3, far_rate = 60, writeback_rate = 40, bitmap_rate = 20, ring_rate = 250;

  std::deque<FailedBurst> host_failed, frame_failed, far_failed, alloc_failed, writeback_failed;
  std::map<uint64_t, std::vector<FailedBurst*>> open_by_addr[2];  // near, far
  std::map<uint64_t, unsigned> writeback_left;
  std::set<uint64_t> writeback_retry;
  unsigned ring_seen = 0;
  std::map<uint8_t, uint64_t> quiet_until[2];
  std::map<uint64_t, uint64_t> retired_frames;    // frame, cycle of the failed B
  std::map<uint64_t, uint64_t> retired_sectors;   // sector, cycle of the failed B
  std::vector<Bench::LogEntry> log;
  std::vector<HostTxnPtr> txns;

  struct PromotionOutcome {
    uint64_t page;
    HostTxnPtr txn;
    unsigned state;
  };
  std::vector<PromotionOutcome> promotion_outcomes;

  void setup();
  void attach();
  void traffic_round(unsigned count);
  void pop_log();
  void touch_all();
  void failed_promotions();
  void check_failed_promotions();
  void read_back();
  void check_log(const std::vector<uint32_t>& counters);
  void check_host_pages();
  void check_job_pages();
  void check_table();
  bool class_of_ring(uint64_t addr, unsigned& cls) const;

 private:
  void near_burst(uint8_t id, uint64_t addr, unsigned len, const std::vector<std::vector<uint8_t>>& strobe,
                  unsigned& resp, bool& land);
  void far_burst(uint8_t id, uint64_t addr, unsigned len, unsigned& resp, bool& land);
  void write_done(unsigned port, uint64_t addr, unsigned resp);
  void check_not_retired(unsigned port, uint8_t id, uint64_t addr, unsigned len, const char* what);
  unsigned pick_error();
  bool class_of_bitmap(uint64_t addr, unsigned& cls, uint64_t& first_slot) const;
  uint64_t slots(unsigned cls) const { return cls == 0 ? layout.frame_count : layout.class_slot_count[cls]; }
};


// Transaction-level reference model of host-visible pages
#pragma once

#include <set>
#include <unordered_map>

#include "entry.h"
#include "host_driver.h"

struct Layout {
  uint64_t page_count = 16384;
  uint64_t table_base = 0x0;
  uint64_t ring_base = 0x200000;
  uint64_t bitmap_base = 0x280000;
  uint64_t frame_base = 0x400000;
  uint64_t frame_count = 8192;
  uint64_t class_sector_base[8] = {};
  uint64_t class_slot_count[8] = {};
  Layout() {
    for (unsigned c = 1; c < 8; c++) {
      class_sector_base[c] = uint64_t(c - 1) * 0x10000;
      class_slot_count[c] = 4096;
    }
  }
  uint64_t entry_addr(uint64_t page) const { return table_base + 16 * page; }
  uint64_t frame_addr(uint64_t frame) const { return frame_base + 4096 * frame; }
};

using PageBytes = std::array<uint8_t, 4096>;

struct PageInfo {
  std::shared_ptr<PageBytes> initial;  // null reads as zeros
  uint64_t quarantined_since = ~0ULL;  // requests accepted after this must fail
  bool may_error = false;              // any access may fail
  bool quarantine_on_error = true;     // an observed failure quarantines the page
  std::set<unsigned> may_poison_lines;
  bool expect_lz4_accept = true;
  bool preloaded_near = false;
  bool referenced_expected = false;  // a lookup found the page NEAR and set its reference bit
  bool location_cleared = false;     // quarantined with no frame or far slot left in the entry
  bool write_may_fail = false;       // a near error on a host write answers SLVERR, and each line may hold either value
  bool job_may_fail = false;         // a failed frame write of a job may poison reads and fail writes, data dropped
};

struct ModelStats {
  uint64_t beats_checked = 0, bytes_checked = 0, poisoned = 0, decerr = 0, writes_ok = 0, writes_failed = 0;
  uint64_t deferred = 0;
  uint64_t uncertain = 0, resolved = 0;  // lines of failed host writes, and how many a later read settled
  uint64_t same_cycle = 0;  // reads whose value came from a write accepted in the same cycle
};

class Model : public HostObserver {
 public:
  Layout layout;
  bool enabled = false;
  bool allow_any_poison = false;  // triage only: protocol checks go on while a unit poisons everything
  bool sweep_ran = false;  // the sweep clears reference bits, so they are checked only without it
  ModelStats stats;

  PageInfo& page(uint64_t page_number) { return pages_[page_number]; }
  bool known(uint64_t page_number) const { return pages_.count(page_number) != 0; }
  void set_content(uint64_t page_number, std::shared_ptr<PageBytes> content);
  // The current value of a line once every write to it is resolved
  Line line_value(uint64_t page_number, unsigned line, uint64_t before_cycle, bool* pending = nullptr) const;
  // Whether a line may hold these bytes once every write to it is resolved
  bool line_possible(uint64_t page_number, unsigned line, const uint8_t* bytes) const;
  PageBytes page_value(uint64_t page_number) const;
  void release(uint64_t page_number, uint64_t cycle);
  // A zero fill that fails on its frame writes quarantines the page, and the waiting write answers SLVERR
  void zero_fill_may_fail(uint64_t page_number);
  void forget_history();
  void check_settled() const;

  void read_accepted(HostTxn& txn) override;
  void write_accepted(HostTxn& txn) override;
  void read_beat(HostTxn& txn, unsigned beat) override;
  void write_done(HostTxn& txn) override;

 private:
  struct Version {
    uint64_t cycle;
    Line data;
    uint64_t mask;
    uint64_t seq;
    enum State { kPending, kApplied, kDropped, kUncertain } state;
  };
  struct Candidate {
    Line value;
    uint32_t landed;  // one bit per uncertain version, in history order
  };
  struct Deferred {
    uint64_t page;
    unsigned line;
    uint64_t accept_cycle;
    Line observed;
    unsigned low, high;
    uint64_t seq;
    unsigned beat;
  };

  bool must_fail(uint64_t page_number, uint64_t accept_cycle) const;
  bool may_fail(uint64_t page_number, unsigned line) const;
  void note_failure(uint64_t page_number);
  std::vector<Candidate> candidates(uint64_t page_number, unsigned line, uint64_t before_cycle, bool* pending,
                                    std::vector<size_t>* uncertain) const;
  bool try_check(const Deferred& check);
  void retry_deferred();

  std::unordered_map<uint64_t, PageInfo> pages_;
  std::unordered_map<uint64_t, std::vector<Version>> history_;  // by line address >> 6
  std::vector<Deferred> deferred_;
};

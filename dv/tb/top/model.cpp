#include "model.h"

namespace {

uint64_t line_key(uint64_t page, unsigned line) { return (page << 6) | line; }

bool all_zero(const Line& data) {
  for (auto byte : data)
    if (byte) return false;
  return true;
}

}  // namespace

void Model::set_content(uint64_t page_number, std::shared_ptr<PageBytes> content) {
  pages_[page_number].initial = std::move(content);
  for (unsigned line = 0; line < 64; line++) history_.erase(line_key(page_number, line));
}

Line Model::line_value(uint64_t page_number, unsigned line, uint64_t before_cycle, bool* pending) const {
  Line value{};
  auto info = pages_.find(page_number);
  if (info != pages_.end() && info->second.initial) memcpy(value.data(), info->second.initial->data() + 64 * line, 64);
  auto found = history_.find(line_key(page_number, line));
  if (found == history_.end() || before_cycle == 0) return value;
  for (auto& version : found->second) {
    if (version.cycle >= before_cycle) break;
    if (version.state == Version::kPending && pending) *pending = true;
    if (version.state != Version::kApplied) continue;
    for (unsigned i = 0; i < 64; i++)
      if ((version.mask >> i) & 1) value[i] = version.data[i];
  }
  return value;
}

std::vector<Model::Candidate> Model::candidates(uint64_t page_number, unsigned line, uint64_t before_cycle,
                                               bool* pending, std::vector<size_t>* uncertain) const {
  std::vector<Candidate> values{Candidate{line_value(page_number, line, 0), 0}};
  auto found = history_.find(line_key(page_number, line));
  if (found == history_.end()) return values;
  unsigned branch = 0;
  for (size_t index = 0; index < found->second.size(); index++) {
    const Version& version = found->second[index];
    if (version.cycle >= before_cycle) break;
    if (version.state == Version::kPending && pending) *pending = true;
    if (version.state != Version::kApplied && version.state != Version::kUncertain) continue;
    std::vector<Candidate> next;
    for (auto& candidate : values) {
      if (version.state == Version::kUncertain) next.push_back(candidate);
      Candidate written = candidate;
      for (unsigned i = 0; i < 64; i++)
        if ((version.mask >> i) & 1) written.value[i] = version.data[i];
      if (version.state == Version::kUncertain) written.landed |= 1u << branch;
      next.push_back(written);
    }
    if (version.state == Version::kUncertain) {
      TB_CHECK(branch < 10, "model: page %#llx line %u has more than 10 unresolved failed writes",
               (unsigned long long)page_number, line);
      if (uncertain) uncertain->push_back(index);
      branch++;
    }
    values.swap(next);
  }
  return values;
}

bool Model::line_possible(uint64_t page_number, unsigned line, const uint8_t* bytes) const {
  for (auto& candidate : candidates(page_number, line, ~0ULL, nullptr, nullptr))
    if (!memcmp(candidate.value.data(), bytes, 64)) return true;
  return false;
}

PageBytes Model::page_value(uint64_t page_number) const {
  PageBytes bytes;
  for (unsigned line = 0; line < 64; line++) {
    Line value = line_value(page_number, line, ~0ULL);
    memcpy(bytes.data() + 64 * line, value.data(), 64);
  }
  return bytes;
}

void Model::release(uint64_t page_number, uint64_t cycle) {
  auto& info = pages_[page_number];
  info.quarantined_since = ~0ULL;
  info.may_error = false;
  info.may_poison_lines.clear();
  info.location_cleared = false;
  info.referenced_expected = false;
  info.preloaded_near = false;
  for (unsigned line = 0; line < 64; line++)
    history_[line_key(page_number, line)].push_back(Version{cycle, Line{}, ~0ULL, 0, Version::kApplied});
}

void Model::zero_fill_may_fail(uint64_t page_number) {
  auto& info = pages_[page_number];
  info.may_error = true;
  info.quarantine_on_error = true;
  info.location_cleared = true;
}

void Model::forget_history() {
  pages_.clear();
  history_.clear();
  deferred_.clear();
}

void Model::check_settled() const {
  for (auto& [key, versions] : history_)
    for (auto& version : versions)
      TB_CHECK(version.state != Version::kPending, "model: write to page %#llx line %u never answered",
               (unsigned long long)(key >> 6), unsigned(key & 63));
  TB_CHECK(deferred_.empty(), "model: %zu read checks never resolved", deferred_.size());
}

bool Model::must_fail(uint64_t page_number, uint64_t accept_cycle) const {
  auto info = pages_.find(page_number);
  return info != pages_.end() && info->second.quarantined_since < accept_cycle;
}

bool Model::may_fail(uint64_t page_number, unsigned line) const {
  if (allow_any_poison) return true;
  auto info = pages_.find(page_number);
  if (info == pages_.end()) return false;
  return info->second.may_error || info->second.job_may_fail || info->second.may_poison_lines.count(line) ||
         info->second.quarantined_since != ~0ULL;
}

void Model::note_failure(uint64_t page_number) {
  auto& info = pages_[page_number];
  if (info.may_error && info.quarantine_on_error) info.quarantined_since = std::min(info.quarantined_since, tb_cycle());
}

void Model::read_accepted(HostTxn&) {}

void Model::write_accepted(HostTxn& txn) {
  std::map<unsigned, Version> by_line;
  for (size_t b = 0; b < txn.beats.size(); b++) {
    unsigned line = line_of(txn.beats[b].addr);
    auto& version = by_line.try_emplace(line, Version{txn.accept_cycle, Line{}, 0, txn.seq, Version::kPending})
                        .first->second;
    for (unsigned lane = 0; lane < 64; lane++)
      if ((txn.wstrb[b] >> lane) & 1) {
        version.data[lane] = txn.wdata[b][lane];
        version.mask |= 1ULL << lane;
      }
  }
  for (auto& [line, version] : by_line) history_[line_key(txn.page(), line)].push_back(version);
}

void Model::write_done(HostTxn& txn) {
  uint64_t page_number = txn.page();
  unsigned resp = txn.bresp;
  const char* what = nullptr;
  if (!enabled) {
    if (resp != kSlverr) what = "SLVERR from a disabled block";
  } else if (page_number >= layout.page_count) {
    if (resp != kDecerr) what = "DECERR for a page past PAGE_COUNT";
  } else if (must_fail(page_number, txn.accept_cycle)) {
    if (resp != kSlverr) what = "SLVERR for a quarantined page";
  } else if (resp == kSlverr) {
    bool allowed = known(page_number) && pages_.at(page_number).write_may_fail;
    for (unsigned line : txn.lines()) allowed |= may_fail(page_number, line);
    if (!allowed) what = "OKAY";
    note_failure(page_number);
  } else if (resp != kOkay) {
    what = "OKAY";
  }
  TB_CHECK(!what, "host B: write ID %#x addr %#llx (page %#llx) answered %u, expected %s", txn.id,
           (unsigned long long)txn.addr, (unsigned long long)page_number, resp, what);
  if (resp == kOkay && enabled && page_number < layout.page_count) pages_[page_number].referenced_expected = true;
  if (resp == kOkay)
    stats.writes_ok++;
  else
    stats.writes_failed++;

  // A near error on one line fails the whole write, but its other lines may have landed
  bool partial = resp == kSlverr && enabled && page_number < layout.page_count &&
                 !must_fail(page_number, txn.accept_cycle) && pages_[page_number].write_may_fail;
  for (unsigned line : txn.lines()) {
    auto found = history_.find(line_key(page_number, line));
    if (found == history_.end()) continue;
    for (auto& version : found->second)
      if (version.seq == txn.seq && version.state == Version::kPending) {
        version.state = resp == kOkay ? Version::kApplied : partial ? Version::kUncertain : Version::kDropped;
        stats.uncertain += partial;
      }
  }
  retry_deferred();
}

bool Model::try_check(const Deferred& check) {
  // A write accepted in the same cycle as the read counts as the older one
  bool pending = false;
  std::vector<size_t> uncertain;
  auto values = candidates(check.page, check.line, check.accept_cycle + 1, &pending, &uncertain);
  if (pending) return false;
  auto fits = [&](const Line& value) {
    for (unsigned lane = check.low; lane <= check.high; lane++)
      if (value[lane] != check.observed[lane]) return false;
    return true;
  };
  uint32_t always = ~0u, ever = 0;
  const Line* first_fit = nullptr;
  for (auto& candidate : values)
    if (fits(candidate.value)) {
      if (!first_fit) first_fit = &candidate.value;
      always &= candidate.landed;
      ever |= candidate.landed;
    }
  if (!first_fit) {
    const Line& expected = values.back().value;
    for (unsigned lane = check.low; lane <= check.high; lane++)
      if (expected[lane] != check.observed[lane])
        tb_fail("host R: page %#llx line %u byte %u read %#04x, expected %#04x (read seq %llu beat %u, %zu possible "
                "values)",
                (unsigned long long)check.page, check.line, lane, check.observed[lane], expected[lane],
                (unsigned long long)check.seq, check.beat, values.size());
  }

  // The read tells which failed writes landed, and later reads must agree
  auto& versions = history_[line_key(check.page, check.line)];
  for (size_t branch = 0; branch < uncertain.size(); branch++) {
    Version& version = versions[uncertain[branch]];
    if ((always >> branch) & 1) {
      version.state = Version::kApplied;
      stats.resolved++;
    } else if (!((ever >> branch) & 1)) {
      version.state = Version::kDropped;
      stats.resolved++;
    }
  }

  Line older = line_value(check.page, check.line, check.accept_cycle);
  for (unsigned lane = check.low; lane <= check.high; lane++)
    if (older[lane] != (*first_fit)[lane]) {
      stats.same_cycle++;
      break;
    }
  return true;
}

void Model::retry_deferred() {
  std::vector<Deferred> still;
  for (auto& check : deferred_)
    if (!try_check(check)) still.push_back(check);
  deferred_.swap(still);
}

void Model::read_beat(HostTxn& txn, unsigned beat) {
  uint64_t page_number = txn.page();
  const auto& lanes = txn.beats[beat];
  unsigned line = line_of(lanes.addr);
  unsigned resp = txn.rresp[beat];
  bool poison = txn.rpoison[beat];
  const Line& data = txn.rdata[beat];
  stats.beats_checked++;

  auto fail = [&](const char* why) {
    tb_fail("host R: ID %#x addr %#llx beat %u (page %#llx line %u): resp %u poison %u, %s", txn.id,
            (unsigned long long)txn.addr, beat, (unsigned long long)page_number, line, resp, poison, why);
  };

  if (enabled && page_number >= layout.page_count) {
    if (resp != kDecerr || poison) fail("expected DECERR without poison");
    if (!all_zero(data)) fail("DECERR beat carries data");
    stats.decerr++;
    return;
  }
  if (!enabled || must_fail(page_number, txn.accept_cycle)) {
    if (resp != kSlverr || !poison) fail("expected SLVERR with poison");
    if (!all_zero(data)) fail("poisoned beat carries data");
    stats.poisoned++;
    return;
  }
  if (poison) {
    if (resp != kSlverr) fail("poison without SLVERR");
    if (!all_zero(data)) fail("poisoned beat carries data");
    if (!may_fail(page_number, line)) fail("unexpected poison");
    note_failure(page_number);
    stats.poisoned++;
    return;
  }
  if (resp != kOkay) fail("expected OKAY");

  auto info = pages_.find(page_number);
  if (info != pages_.end() && info->second.preloaded_near) info->second.referenced_expected = true;

  Deferred check{page_number, line, txn.accept_cycle, data, lanes.low, lanes.high, txn.seq, beat};
  stats.bytes_checked += lanes.high - lanes.low + 1;
  if (!try_check(check)) {
    deferred_.push_back(check);
    stats.deferred++;
  }
}

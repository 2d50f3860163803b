#include "host_checks.h"

#include <iterator>
#include <map>
#include <set>
#include <utility>
#include <vector>

#include "ia_test_util.h"

namespace ia {
namespace {

unsigned long long ull(uint64_t value) { return static_cast<unsigned long long>(value); }

// Every held line is visited once per sweep, a line found wrong every few cycles until it is right again.
constexpr uint64_t kSweepCycles = 256;
constexpr uint64_t kSuspectPeriod = 8;
// Tag writes wait in a write buffer, and a victim's back-invalidates wait for DBI credits, so a held line may
// look wrong for a while. Only cycles in which the block held a DBI credit count towards the limit.
constexpr uint64_t kSettleCycles = 1000;

enum class Verdict { kGood, kMissing, kMissingBi, kNoSharer, kNotOwner };

struct Suspect {
  uint64_t first = 0;
  uint64_t counted = 0;
  uint64_t last_seen = 0;
  Verdict verdict = Verdict::kGood;
};

class HostChecker {
 public:
  void on_cycle(Tb& tb);
  void forget(uint64_t line) { forgotten_.insert(line); }
  HostCheckStats stats;

 private:
  Verdict judge(Tb& tb, int agent, uint64_t line);
  void restart(Tb& tb);

  uint64_t reset_seen_ = ~0ULL;
  std::vector<std::pair<int, uint64_t>> sweep_;
  size_t cursor_ = 0;
  uint64_t sweep_start_ = 0;
  std::map<std::pair<int, uint64_t>, Suspect> suspects_;
  std::set<uint64_t> forgotten_;
  std::set<std::pair<int, uint64_t>> bi_seen_;
};

HostChecker& checker() {
  static HostChecker instance;
  return instance;
}

const char* verdict_text(Verdict v) {
  switch (v) {
    case Verdict::kMissing:
      return "is neither resident nor back-invalidated";
    case Verdict::kNoSharer:
      return "is resident without the agent's sharer bit";
    case Verdict::kNotOwner:
      return "is held in E or M, but the entry does not record the agent as owner and only sharer";
    default:
      return "is in order";
  }
}

void HostChecker::restart(Tb& tb) {
  reset_seen_ = tb.reset_release;
  sweep_.clear();
  cursor_ = 0;
  suspects_.clear();
  forgotten_.clear();
  bi_seen_.clear();
}

// A line counts as resident when its entry is clean or dirty; a pending entry is still on its way to the grant.
Verdict HostChecker::judge(Tb& tb, int agent, uint64_t line) {
  HostState s = tb.host.state(agent, line);
  if (s == HostState::kI) return Verdict::kGood;
  uint64_t word = 0;
  int way = tb.find_way(line, &word);
  bool resident = way >= 0 && entry_state(word) != kStateP;
  if (!resident) return tb.host.bi_outstanding(agent, line) ? Verdict::kMissingBi : Verdict::kMissing;
  if (tb.host.bi_outstanding(agent, line)) return Verdict::kGood;
  uint32_t sharers = entry_sharers(word);
  if (!((sharers >> agent) & 1)) return Verdict::kNoSharer;
  if ((s == HostState::kE || s == HostState::kM) && (!entry_owner(word) || sharers != (1U << agent))) {
    return Verdict::kNotOwner;
  }
  return Verdict::kGood;
}

void HostChecker::on_cycle(Tb& tb) {
  if (tb.reset_release != reset_seen_) restart(tb);
  if (!tb.host.link_up() || tb.stop) return;
  bool credit = tb.host.dbi_credits_at_block() > 0;

  // SWEEP
  if (cursor_ >= sweep_.size() && tb.cycle - sweep_start_ >= kSweepCycles) {
    tb.host.held_pairs(&sweep_);
    cursor_ = 0;
    sweep_start_ = tb.cycle;
  }
  size_t quota = sweep_.size() / kSweepCycles + 1;
  for (; quota > 0 && cursor_ < sweep_.size(); quota--, cursor_++) {
    const auto& pair = sweep_[cursor_];
    if (forgotten_.count(pair.second) || suspects_.count(pair)) continue;
    Verdict v = judge(tb, pair.first, pair.second);
    stats.lines_checked++;
    if (v == Verdict::kGood || v == Verdict::kMissingBi) continue;
    stats.missing_seen++;
    suspects_[pair] = Suspect{tb.cycle, 0, tb.cycle, v};
  }

  // VICTIMS
  // A back-invalidate of a line that is not resident belongs to an eviction, whose victim the block holds.
  for (const auto& pair : tb.host.open_back_invalidates()) {
    if (bi_seen_.count(pair)) continue;
    bi_seen_.insert(pair);
    if (tb.find_way(pair.second) < 0) stats.missing_bi++;
  }
  for (auto it = bi_seen_.begin(); it != bi_seen_.end();) {
    it = tb.host.open_back_invalidates().count(*it) ? std::next(it) : bi_seen_.erase(it);
  }

  // SUSPECTS
  for (auto it = suspects_.begin(); it != suspects_.end();) {
    Suspect& sus = it->second;
    if (credit) sus.counted++;
    if (tb.cycle - sus.last_seen < kSuspectPeriod) {
      ++it;
      continue;
    }
    sus.last_seen = tb.cycle;
    Verdict v = judge(tb, it->first.first, it->first.second);
    if (v == Verdict::kGood || v == Verdict::kMissingBi) {
      it = suspects_.erase(it);
      continue;
    }
    sus.verdict = v;
    if (sus.counted > kSettleCycles) {
      Log::get().error("host checks: agent %d holds line %09llx in state %d, and the line %s since cycle %llu "
                       "(%llu of those cycles with a DBI credit at the block)",
                       it->first.first, ull(it->first.second), static_cast<int>(tb.host.state(it->first.first, it->first.second)),
                       verdict_text(v), ull(sus.first), ull(sus.counted));
      it = suspects_.erase(it);
      continue;
    }
    ++it;
  }
}

}  // namespace

void attach_host_checks(Tb& tb) {
  if (tb.cycle_hook) return;
  tb.cycle_hook = [](Tb& t) { checker().on_cycle(t); };
}

void host_checks_forget(uint64_t line) { checker().forget(line); }

const HostCheckStats& host_check_stats() { return checker().stats; }

}  // namespace ia

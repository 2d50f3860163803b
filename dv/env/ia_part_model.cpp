#include "ia_part_model.h"

#include <algorithm>
#include <set>

namespace ia {

PartModel::PartModel(const BuildCfg& build) : build_(build) { reset(); }

void PartModel::reset() {
  sets_.clear();
  total_.fill(0);
  min_.fill(0);
  // reset values, the line count of the full build as the maximum
  max_.fill(kQuotaMaxReset);
  hits.fill(0);
  misses.fill(0);
  stash_write_through.fill(0);
  ambiguous_victims = 0;
}

void PartModel::set_quota(int part, uint32_t min_lines, uint32_t max_lines) {
  min_[part] = min_lines;
  max_[part] = max_lines;
}

uint64_t PartModel::key(uint64_t line) const { return ((line << 6) & build_.pa_mask()) >> 6 & la_mask(); }

uint64_t PartModel::set_key(uint64_t line) const {
  uint64_t la = key(line);
  return static_cast<uint64_t>(slice_of(la)) * static_cast<uint64_t>(build_.sets_per_slice) +
         set_of(la, build_.set_bits());
}

bool PartModel::resident(uint64_t line) const {
  auto it = sets_.find(set_key(line));
  if (it == sets_.end()) return false;
  uint64_t la = key(line);
  return std::any_of(it->second.begin(), it->second.end(), [&](const Way& w) { return w.line == la; });
}

int PartModel::lines_in_set(uint64_t line, int part) const {
  auto it = sets_.find(set_key(line));
  if (it == sets_.end()) return 0;
  return static_cast<int>(
      std::count_if(it->second.begin(), it->second.end(), [&](const Way& w) { return w.part == part; }));
}

PartModel::Result PartModel::access(uint64_t line, int part, Kind kind) {
  Result result;
  uint64_t la = key(line);
  auto& ways = sets_[set_key(line)];
  for (Way& w : ways) {
    if (w.line == la) {
      hits[part]++;
      if (kind == Kind::kRead && w.stashed) {
        w.stashed = false;
        if (w.part != part && !at_max(part) && !protect(w.part)) {
          total_[w.part]--;
          total_[part]++;
          w.part = part;
        }
      } else if (kind != Kind::kRead) {
        w.stashed = kind == Kind::kStash;
      }
      return result;
    }
  }
  misses[part]++;

  // eligible victims
  bool below = total_[part] < max_[part];
  bool invalid = below && ways.size() < static_cast<size_t>(kNumWays);
  std::vector<size_t> over, rest;
  for (size_t n = 0; n < ways.size(); n++) {
    int owner = ways[n].part;
    if (owner != part && !(below && !protect(owner))) continue;
    (at_max(owner) ? over : rest).push_back(n);
  }
  if (!invalid && over.empty() && rest.empty()) {
    bool own = std::any_of(ways.begin(), ways.end(), [&](const Way& w) { return w.part == part; });
    result.reason = (at_max(part) && !own) ? Reason::kAtMax : Reason::kNoWay;
    if (kind == Kind::kRead) {
      result.outcome = Outcome::kReadAround;
    } else {
      result.outcome = Outcome::kWriteThrough;
      if (kind == Kind::kStash) stash_write_through[static_cast<int>(result.reason)]++;
    }
    return result;
  }

  result.outcome = Outcome::kAllocate;
  if (!invalid) {
    const std::vector<size_t>& group = over.empty() ? rest : over;
    std::set<int> parts;
    for (size_t n : group) parts.insert(ways[n].part);
    size_t pick = group.front();
    if (parts.size() > 1) {
      result.ambiguous = true;
      ambiguous_victims++;
    }
    result.victim_part = ways[pick].part;
    total_[ways[pick].part]--;
    ways.erase(ways.begin() + static_cast<std::ptrdiff_t>(pick));
  }
  ways.push_back({la, part, kind == Kind::kStash});
  total_[part]++;
  return result;
}

}  // namespace ia

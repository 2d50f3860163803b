#pragma once

#include <cstdint>
#include <cstdio>
#include <functional>
#include <map>
#include <string>

namespace ia {

class Cover {
 public:
  void hit(const std::string& name, uint64_t count = 1) { counts_[name] += count; }
  // A literal name is looked up as it is, without building a string on every hit.
  void hit(const char* name, uint64_t count = 1) {
    auto it = counts_.find(name);
    if (it == counts_.end()) {
      counts_.emplace(name, count);
    } else {
      it->second += count;
    }
  }
  void dump(FILE* out, const std::string& test) const {
    for (const auto& kv : counts_)
      std::fprintf(out, "cover %s %s %llu\n", test.c_str(), kv.first.c_str(),
                   static_cast<unsigned long long>(kv.second));
  }
  uint64_t count(const std::string& name) const {
    auto it = counts_.find(name);
    return it == counts_.end() ? 0 : it->second;
  }

 private:
  std::map<std::string, uint64_t, std::less<>> counts_;
};

}  // namespace ia

#pragma once

#include <functional>
#include <initializer_list>
#include <map>
#include <string>
#include <utility>
#include <vector>

namespace ia {

class Tb;

using TestFn = std::function<void(Tb&)>;

struct TestRegistry {
  std::map<std::string, TestFn> tests;
  std::vector<std::string> duplicates;

  static TestRegistry& get() {
    static TestRegistry registry;
    return registry;
  }
};

// Each test file registers its tests through one table at static initialization.
struct TestTable {
  TestTable(std::initializer_list<std::pair<const char*, TestFn>> entries) {
    auto& registry = TestRegistry::get();
    for (const auto& entry : entries) {
      if (!registry.tests.emplace(entry.first, entry.second).second) registry.duplicates.push_back(entry.first);
    }
  }
};

}  // namespace ia

#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <memory>
#include <string>

#include "ia_registry.h"
#include "ia_tb.h"

#ifndef IA_SETS_PER_SLICE
#define IA_SETS_PER_SLICE 256
#endif
#ifndef IA_PA_WIDTH
#define IA_PA_WIDTH 37
#endif

int main(int argc, char** argv) {
  using namespace ia;
  auto ctx = std::make_unique<VerilatedContext>();
  ctx->commandArgs(argc, argv);
  ctx->fatalOnError(false);

  std::string test = "smoke";
  uint64_t seed = 1;
  if (const char* arg = ctx->commandArgsPlusMatch("test=")) {
    if (*arg) test = std::string(arg).substr(std::strlen("+test="));
  }
  if (const char* arg = ctx->commandArgsPlusMatch("seed=")) {
    if (*arg) seed = std::strtoull(arg + std::strlen("+seed="), nullptr, 10);
  }

  const auto& tests = TestRegistry::get().tests;
  auto it = tests.find(test);
  BuildCfg build;
  build.sets_per_slice = IA_SETS_PER_SLICE;
  build.pa_width = IA_PA_WIDTH;
  if (!TestRegistry::get().duplicates.empty()) {
    std::printf("TEST %s seed %llu build %d/%d: FAIL test %s is registered twice\n", test.c_str(),
                static_cast<unsigned long long>(seed), build.sets_per_slice, build.pa_width,
                TestRegistry::get().duplicates.front().c_str());
    return 2;
  }
  if (it == tests.end()) {
    std::printf("TEST %s seed %llu build %d/%d: FAIL unknown test\n", test.c_str(),
                static_cast<unsigned long long>(seed), build.sets_per_slice, build.pa_width);
    return 2;
  }

  int status;
  {
    Tb tb(ctx.get(), build, seed);
    if (const char* arg = ctx->commandArgsPlusMatch("trace_addr=")) {
      if (*arg) tb.golden.trace_addr = std::strtoull(arg + std::strlen("+trace_addr="), nullptr, 16);
    }
    if (const char* arg = ctx->commandArgsPlusMatch("stop_cycle=")) {
      if (*arg) tb.stop_cycle = std::strtoull(arg + std::strlen("+stop_cycle="), nullptr, 10);
    }
    if (const char* arg = ctx->commandArgsPlusMatch("keep_going")) {
      tb.keep_going = (*arg != 0);
      if (tb.keep_going) Log::get().max_print = 500;
    }
    it->second(tb);
    if (!tb.stop) tb.drain(20000);
    tb.cover.dump(stdout, test);
    status = Log::get().errors == 0 ? 0 : 1;
    std::printf("TEST %s seed %llu build %d/%d: %s cycles %llu errors %d%s%s\n", test.c_str(),
                static_cast<unsigned long long>(seed), build.sets_per_slice, build.pa_width,
                status == 0 ? "PASS" : "FAIL", static_cast<unsigned long long>(tb.cycle), Log::get().errors,
                status == 0 ? "" : " first: ", Log::get().first.c_str());
  }
  return status;
}

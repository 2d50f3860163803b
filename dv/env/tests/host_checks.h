#pragma once

#include <cstdint>

#include "ia_tb.h"

namespace ia {

// Inclusion and directory checks of every line an agent holds, run from the testbench's cycle hook while
// traffic runs. Installed once per test; a reset of the block clears what it has seen.
void attach_host_checks(Tb& tb);

// A line whose tag entry the test destroys on purpose is no longer expected to stay resident.
void host_checks_forget(uint64_t line);

// Lines held and checked, and held lines found neither resident nor back-invalidated, since the start.
struct HostCheckStats {
  uint64_t lines_checked = 0;
  uint64_t missing_seen = 0;
  uint64_t missing_bi = 0;  // back-invalidates of lines that were not resident, that is of victims
};
const HostCheckStats& host_check_stats();

}  // namespace ia

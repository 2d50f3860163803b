#pragma once

#include <array>
#include <cstdint>
#include <utility>
#include <vector>

#include "ia_registry.h"
#include "ia_tb.h"

namespace ia {

constexpr int kResetCycles = 10;
constexpr uint64_t kInitLimit = 5000;

// BRING-UP AND TRAFFIC
bool bring_up(Tb& tb);

void set_backpressure(Tb& tb, double client_ready, double mem_ready);

// Keeps every port busy with random bursts until each has issued its share.
void run_random(Tb& tb, const TrafficCfg& cfg, int bursts_per_port, uint64_t limit, int ports_mask = 0xFF);

// Lines of one set of one slice, to force evictions.
std::vector<uint64_t> set_lines(const Tb& tb, int slice, uint64_t set, int count, uint64_t first_tag);

// REGISTERS AND MEMORY ERRORS
uint32_t reg_field(uint32_t value, uint32_t mask, uint32_t shift);

void poison_line(Tb& tb, uint64_t line, bool read_error, int ruser_half);

// Occupancy registers against the lines the test allocated; the cache starts empty and no set overflows.
void check_occupancy(Tb& tb, const std::array<uint32_t, 32>& expect);

// ERROR LOG
void clear_error_log(Tb& tb);

uint32_t err_count(Tb& tb, uint32_t kind);

struct Capture {
  bool valid;
  uint32_t kind, slice, source, set, way;
  uint64_t addr;
};

Capture read_capture(Tb& tb);

// The address is the request line where the source knows one and zero otherwise, so zero is also accepted.
// addr ~0 accepts any address.
void expect_capture(Tb& tb, const char* what, uint32_t kind, uint32_t source, int slice, uint64_t set, int way,
                    uint64_t addr);

void set_scrub(Tb& tb, bool enable, uint32_t interval);

// OCCUPANCY
std::array<uint32_t, 32> read_occupancy(Tb& tb);

// Tag writes wait in a write buffer for a few cycles, so the tags are read only on an idle block.
bool compare_recount(Tb& tb, const char* when);

// LINES
std::pair<int, uint64_t> slice_set(const Tb& tb, uint64_t line);

uint64_t line_addr(const Tb& tb, uint64_t line);

void read_line(Tb& tb, int port, uint64_t line);

uint64_t write_line(Tb& tb, int port, uint64_t line, int user = 0);

uint64_t slverr_beats(const Tb& tb);

// DATA BACKDOOR
// Positions of the bits of coded word k of half h in the 578-bit line.
std::vector<int> data_word_bits(int half, int k);

bool line_bit(const std::vector<uint8_t>& bytes, int pos);

}  // namespace ia

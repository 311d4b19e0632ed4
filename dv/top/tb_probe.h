#pragma once

#include <cstdint>
#include <vector>

#include "tb_env.h"

namespace tb {

// Ingress ring occupancy per tenant as the scheduler sees it (io_sch_avail, io_sch_lavail).
struct RingLevels {
  int level[kTen][2] = {};
  int peak[kTen][2] = {};
  void clear_peaks();
};

RingLevels& ring_levels();

// Every choice of the scheduler, a batch or a drain turn, from its bound checker.
struct Choice {
  uint64_t cycle = 0;
  int tenant = 0;
  bool reserved = false;
  int cost = 0;
  int deficit_before = 0;
  bool drain = false;  // a drain turn, charged its length
};

struct ChoiceLog {
  const Env* env = nullptr;  // cycle source, set by the test that reads the log
  std::vector<Choice> choices;
};

ChoiceLog& choice_log();

// Cycles of the setting sampling instants that the bound probes see.
enum InstantKind { kInstantPush = 0, kInstantHeader = 1, kInstantDlFirst = 2, kInstantEstStart = 3 };

struct Instant {
  uint64_t cycle = 0;
  int kind = 0;
  int tenant = 0;
  int info = 0;  // job id of a DL vector or an EST job
};

struct InstantLog {
  const Env* env = nullptr;  // cycle source; nothing is logged while it is unset
  std::vector<Instant> seen;
  // First instant of kind and tenant at or after cycle, nullptr when none.
  const Instant* first(int kind, int tenant, uint64_t from) const;
};

InstantLog& instant_log();

// Full ops, tile ops and prefetches of the array, from the probe bound to mtr_top.
struct ArrayEvent {
  uint64_t cycle = 0;
  int op_tenant = -1;  // tenant of the full op in this cycle, -1 for none
  int op_path = 0;
  bool tile = false;   // a tile op in this cycle
  int pf_tenant = -1;  // prefetch sent for this tenant
  int pf_kind = -1;    // record kind reported with ap_sch_pf_done
};

struct ArrayLog {
  const Env* env = nullptr;  // cycle source; nothing is logged while it is unset
  std::vector<ArrayEvent> events;
};

ArrayLog& array_log();

// csr_cfg_nprb of the pushing tenant as the scheduler sees it, in the cycle of
// csr_sch_push_valid (phase 0) and in the cycle after (phase 1), and of any
// tenant in the first cycle that shows a new value (phase 2).
struct PushWidth {
  uint64_t cycle = 0;
  int tenant = 0;
  int phase = 0;
  int nprb = 0;
};

struct PushLog {
  const Env* env = nullptr;
  std::vector<PushWidth> seen;
};

PushLog& push_log();

}  // namespace tb

#pragma once

#include <cstdint>
#include <string>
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
  bool op_first = false;    // the op is the first of its batch
  bool tile = false;        // a tile op in this cycle
  bool tile_first = false;  // the tile op carries adm_ap_tile_first
  int pf_tenant = -1;       // prefetch sent for this tenant
  int pf_kind = -1;         // record kind reported with ap_sch_pf_done
  bool pf_drop = false;     // sch_ap_pf_drop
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

// ADMM batches from the probes bound to mtr_admm and mtr_demap: batch starts,
// tile ops, iteration pulses, final vectors, demapped ADMM vectors and soft
// resets, in the order they happen.
enum DrainEventKind {
  kDrainStart = 0,  // info nvec, extra 32 job id + 2 K + slot
  kDrainTile = 1,   // info the first-op flag
  kDrainIter = 2,   // last tile op of an iteration
  kDrainFinal = 3,  // final vector on adm_dm_valid: info slot, extra first + 2 last of batch + 4 last of job
  kDrainOut = 4,    // dm_io_valid: info path, extra as for kDrainFinal
  kDrainReset = 5   // csr_ten_rst
};

struct DrainEvent {
  uint64_t cycle = 0;
  int kind = 0;
  int tenant = -1;
  int info = 0;
  int extra = 0;
};

struct DrainLog {
  const Env* env = nullptr;  // cycle source; nothing is logged while it is unset
  std::vector<DrainEvent> events;
};

DrainLog& drain_log();

// One ADMM batch as the probes saw it. A cycle of zero means that the event did not come.
struct AdmmBatch {
  int tenant = 0;
  int jid = 0;
  int aslot = 0;
  int nvec = 0;
  int iter = 0;
  uint64_t start = 0;
  int tile_ops = 0;
  int iterations = 0;        // adm_csr_cnt_iter pulses
  uint64_t first_tile = 0;
  uint64_t last_tile = 0;    // last tile op of iteration K
  int finals = 0;
  uint64_t first_final = 0;
  uint64_t last_final = 0;   // last final vector on adm_dm_valid
  uint64_t last_out = 0;     // the same vector demapped, on dm_io_valid
  bool last_of_job = false;  // the batch's last final vector carries OPM_LASTJ
  bool dropped = false;      // its tenant was soft reset before its last final vector
  // Cycles from the last tile op to the last final vector, -1 when either is missing.
  int64_t drain_wait() const { return last_tile && last_final ? int64_t(last_final) - int64_t(last_tile) : -1; }
};

// Every batch of the log in start order. Batches iterate one at a time in start order, so a tile
// op with the first flag begins the next started batch, and a tenant's batches drain in its own
// start order. A batch whose tile ops, iteration pulses or final vectors do not add up is listed
// in problems.
std::vector<AdmmBatch> admm_batches(const DrainLog& log, int tiles, std::vector<std::string>* problems);

}  // namespace tb

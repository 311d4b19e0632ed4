#include "tb_probe.h"

#include "Vmtr_top__Dpi.h"

namespace tb {

void RingLevels::clear_peaks() {
  for (int t = 0; t < kTen; ++t) {
    for (int r = 0; r < 2; ++r) peak[t][r] = level[t][r];
  }
}

RingLevels& ring_levels() {
  static RingLevels levels;
  return levels;
}

ChoiceLog& choice_log() {
  static ChoiceLog log;
  return log;
}

InstantLog& instant_log() {
  static InstantLog log;
  return log;
}

ArrayLog& array_log() {
  static ArrayLog log;
  return log;
}

PushLog& push_log() {
  static PushLog log;
  return log;
}

const Instant* InstantLog::first(int kind, int tenant, uint64_t from) const {
  for (const Instant& i : seen) {
    if (i.kind == kind && i.tenant == tenant && i.cycle >= from) return &i;
  }
  return nullptr;
}

}  // namespace tb

// Called by the instant probes bound to mtr_sched, mtr_demap and mtr_dlout.
void tb_instant(int kind, int tenant, int info) {
  tb::InstantLog& log = tb::instant_log();
  if (log.env == nullptr) return;
  tb::Instant i;
  i.cycle = log.env->cycle();
  i.kind = kind;
  i.tenant = tenant;
  i.info = info;
  log.seen.push_back(i);
}

// Called by the ring monitor bound to mtr_sched whenever an occupancy changes.
void tb_ring_level(int tenant, int ring, int level) {
  tb::RingLevels& r = tb::ring_levels();
  if (tenant < 0 || tenant >= tb::kTen || ring < 0 || ring > 1) return;
  r.level[tenant][ring] = level;
  if (level > r.peak[tenant][ring]) r.peak[tenant][ring] = level;
}

// Called by the scheduler checker in the cycle of every choice.
extern "C" void mtr_sched_choice(int tenant, int reserved, int cost, int deficit_before, int drain) {
  tb::ChoiceLog& log = tb::choice_log();
  if (log.env == nullptr) return;
  tb::Choice c;
  c.cycle = log.env->cycle();
  c.tenant = tenant;
  c.reserved = reserved != 0;
  c.cost = cost;
  c.deficit_before = deficit_before;
  c.drain = drain != 0;
  log.choices.push_back(c);
}

// Called by the array probe bound to mtr_top in every cycle with an op, a tile op or a prefetch event.
void tb_array_event(int op_tenant, int op_path, int tile, int pf_tenant, int pf_kind) {
  tb::ArrayLog& log = tb::array_log();
  if (log.env == nullptr) return;
  tb::ArrayEvent e;
  e.cycle = log.env->cycle();
  e.op_tenant = op_tenant;
  e.op_path = op_path;
  e.tile = tile != 0;
  e.pf_tenant = pf_tenant;
  e.pf_kind = pf_kind;
  log.events.push_back(e);
}

// Called by the same probe in the cycle of every push and in the cycle after it.
void tb_push_nprb(int tenant, int phase, int nprb) {
  tb::PushLog& log = tb::push_log();
  if (log.env == nullptr) return;
  tb::PushWidth p;
  p.cycle = log.env->cycle();
  p.tenant = tenant;
  p.phase = phase;
  p.nprb = nprb;
  log.seen.push_back(p);
}

#include "tb_probe.h"

#include <deque>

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

DrainLog& drain_log() {
  static DrainLog log;
  return log;
}

std::vector<AdmmBatch> admm_batches(const DrainLog& log, int tiles, std::vector<std::string>* problems) {
  std::vector<AdmmBatch> out;
  std::deque<size_t> waiting;  // started, first tile op not yet seen
  long current = -1;           // batch of the last first tile op
  auto problem = [&](const std::string& what, uint64_t cycle) {
    if (problems) problems->push_back(what + " at cycle " + std::to_string(cycle));
  };
  for (const DrainEvent& e : log.events) {
    switch (e.kind) {
      case kDrainStart: {
        AdmmBatch b;
        b.tenant = e.tenant;
        b.nvec = e.info;
        b.jid = e.extra >> 5;
        b.iter = (e.extra >> 1) & 15;
        b.aslot = e.extra & 1;
        b.start = e.cycle;
        waiting.push_back(out.size());
        out.push_back(b);
        break;
      }
      case kDrainTile:
        if (e.info) {
          if (waiting.empty()) {
            problem("first tile op with no started batch", e.cycle);
            current = -1;
            break;
          }
          current = long(waiting.front());
          waiting.pop_front();
          out[size_t(current)].first_tile = e.cycle;
        }
        if (current < 0) {
          problem("tile op with no iterating batch", e.cycle);
          break;
        }
        ++out[size_t(current)].tile_ops;
        out[size_t(current)].last_tile = e.cycle;
        break;
      case kDrainIter:
        if (current < 0 || out[size_t(current)].tenant != e.tenant) {
          problem("iteration pulse of tenant " + std::to_string(e.tenant) + " outside its batch", e.cycle);
          break;
        }
        ++out[size_t(current)].iterations;
        break;
      case kDrainFinal: {
        AdmmBatch* b = nullptr;
        for (AdmmBatch& c : out) {
          if (c.tenant == e.tenant && !c.dropped && c.last_final == 0) {
            b = &c;
            break;
          }
        }
        if (b == nullptr || b->aslot != e.info) {
          problem("final vector of tenant " + std::to_string(e.tenant) + " slot " + std::to_string(e.info) +
                      " with no draining batch there", e.cycle);
          break;
        }
        if (b->finals == 0) b->first_final = e.cycle;
        if ((e.extra & 1) != (b->finals == 0 ? 1 : 0)) problem("first-vector flag out of place", e.cycle);
        ++b->finals;
        if (e.extra & 2) {
          b->last_final = e.cycle;
          b->last_of_job = (e.extra & 4) != 0;
          if (b->finals != b->nvec)
            problem("batch of tenant " + std::to_string(b->tenant) + " drained " + std::to_string(b->finals) + " of " +
                        std::to_string(b->nvec) + " vectors", e.cycle);
        }
        break;
      }
      case kDrainOut:
        if (e.info != 1 || !(e.extra & 2)) break;  // last demapped vector of an ADMM batch only
        for (AdmmBatch& c : out) {
          if (c.tenant == e.tenant && c.last_final != 0 && c.last_out == 0) {
            c.last_out = e.cycle;
            break;
          }
        }
        break;
      case kDrainReset:
        for (AdmmBatch& c : out) {
          if (c.tenant == e.tenant && c.last_final == 0) c.dropped = true;
        }
        break;
      default:
        break;
    }
  }
  for (const AdmmBatch& b : out) {
    if (b.dropped || b.last_final == 0) continue;
    const int ops = b.iter * ((b.nvec + tiles - 1) / tiles);
    if (b.tile_ops != ops || b.iterations != b.iter)
      problem("batch of tenant " + std::to_string(b.tenant) + " started at " + std::to_string(b.start) + " had " +
                  std::to_string(b.tile_ops) + " tile ops and " + std::to_string(b.iterations) + " iteration pulses, " +
                  std::to_string(ops) + " and " + std::to_string(b.iter) + " expected", b.last_tile);
  }
  return out;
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

// Called by the array probe bound to mtr_top in every cycle with an op, a tile op, a prefetch event or a drop.
void tb_array_event(int op_tenant, int op_path, int op_first, int tile, int tile_first, int pf_tenant, int pf_kind,
                    int pf_drop) {
  tb::ArrayLog& log = tb::array_log();
  if (log.env == nullptr) return;
  tb::ArrayEvent e;
  e.cycle = log.env->cycle();
  e.op_tenant = op_tenant;
  e.op_path = op_path;
  e.op_first = op_first != 0;
  e.tile = tile != 0;
  e.tile_first = tile_first != 0;
  e.pf_tenant = pf_tenant;
  e.pf_kind = pf_kind;
  e.pf_drop = pf_drop != 0;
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

// Called by the drain probes bound to mtr_admm and mtr_demap.
void tb_drain_event(int kind, int tenant, int info, int extra) {
  tb::DrainLog& log = tb::drain_log();
  if (log.env == nullptr) return;
  tb::DrainEvent e;
  e.cycle = log.env->cycle();
  e.kind = kind;
  e.tenant = tenant;
  e.info = info;
  e.extra = extra;
  log.events.push_back(e);
}

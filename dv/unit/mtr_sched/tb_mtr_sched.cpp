// Scheduler unit test with small models of io, cmem, apply, demap and the filter pipeline.

#include <cinttypes>
#include <cstdio>
#include <algorithm>
#include <cstdlib>
#include <climits>
#include <deque>
#include <functional>
#include <set>
#include <string>
#include <map>
#include <memory>
#include <random>
#include <vector>

#include "Vmtr_sched.h"
#include "verilated.h"
#include "../../model/mtr_model.h"

namespace {

constexpr int kAnt = PARAM_ANT;
constexpr int kLay = PARAM_LAY;
constexpr int kTen = PARAM_TEN;
constexpr int kRecWords = 3 * kAnt / 8 + 1;
constexpr int kSlotWords = (3 * kLay + 7) / 8;
constexpr int kTiles = kAnt / kLay;  // vectors per tile op
constexpr int kTileRt = 12;          // tile op round trip of one ADMM iteration
constexpr int kPm = kRecWords + 1;
constexpr int kPa = kPm + kSlotWords;
constexpr int kSpan = std::max(kRecWords + kSlotWords + 8, kLay / 2 + 12);  // most cycles a short batch holds
constexpr int kPart = (8 * kAnt * kLay) / kTen;  // cmem words per tenant in the testbench
constexpr int kCmemAw = [] { int a = 0; while ((1 << a) < 8 * kAnt * kLay) ++a; return a; }();
constexpr int kLayW = [] { int a = 0; while ((1 << a) < kLay + 1) ++a; return a; }();
constexpr int kPfLatency = kRecWords + 3;  // apply prefetch, pf_valid to pf_done
constexpr int kDmLatency = 9;
constexpr int kDmFirst = kLay / 2 + 9;  // accept to the first op of its batch, at least
constexpr int kDmGap = kLay / 2 + 11;   // between two accepts, at least
constexpr int kCloseLatency = 4;
constexpr int kSymCycles = 3000;
constexpr uint64_t kWatchdog = 2500000;
constexpr int kFlowPrb = (kAnt == 64) ? 64 : 24;  // fits half of a quarter of cmem
constexpr int kDlqDepth = 128;  // DL output FIFO of mtr_io

enum { EST = 0, UL = 1, DL = 2 };
enum { MMSE = 0, ADMM = 1, AUTO = 2, ZF = 3 };
enum {
  ST_OK = 0, ST_MALFORMED = 1, ST_DEADLINE = 2, ST_OVERFLOW = 3, ST_LENGTH = 4, ST_PARTITION = 5, ST_RESET = 6,
  ST_NOT_READY = 7
};
enum {
  VE_NONE = 0, VE_TYPE = 1, VE_PRB = 2, VE_LAYERS = 3, VE_MODE = 4, VE_ITER = 6, VE_WINDOW = 7,
  VE_CMEM = 8, VE_ADMIT = 9, VE_FBUDGET = 10, VE_QFULL = 11, VE_CQ_ROOM = 12, VE_DISABLED = 13
};

uint64_t errors = 0;

void check(bool ok, const char* what, long got, long want) {
  if (!ok && errors++ < 20) std::printf("FAIL %s: got %ld expected %ld\n", what, got, want);
}

template <typename T>
uint64_t field(const T& v, int lsb, int w) {
  uint64_t r = 0;
  for (int i = 0; i < w; ++i) {
    int b = lsb + i;
    r |= (uint64_t)((v[b / 32] >> (b % 32)) & 1u) << i;
  }
  return r;
}
uint64_t qfield(uint64_t v, int lsb, int w) { return (v >> lsb) & ((w == 64) ? ~0ull : ((1ull << w) - 1)); }
void qset(uint64_t& v, int lsb, int w, uint64_t x) {
  uint64_t m = ((w == 64) ? ~0ull : ((1ull << w) - 1)) << lsb;
  v = (v & ~m) | ((x << lsb) & m);
}
template <typename T>
void qsetp(T& port, int lsb, int w, uint64_t x) {
  uint64_t v = port;
  qset(v, lsb, w, x);
  port = v;
}

struct Desc {
  int type = UL, tag = 0, slot = 0, sym = 0, prb0 = 0, nprb = 4, mask = 0xF, layers = 1;
  int kind = MMSE, mod = 0, iter = 1;
};

// Job cost from the scheduling rules, written without reference to the RTL: max(v, SPAN) per
// batch, plus the tile term K max(v / TILES, TILE_RT) per ADMM batch.
long tile_term(int v, int k) { return (long)k * std::max((v + kTiles - 1) / kTiles, kTileRt); }
long portion_cost(int m, bool admm, int k) {
  long cost = 0;
  while (m > 0) {
    int n = m < 4 ? m : 4;
    int v = 12 * n;
    cost += (v > kSpan ? v : kSpan);
    if (admm) cost += tile_term(v, k);
    m -= n;
  }
  return cost;
}
long job_cost(const Desc& d, int bundle_code, int budget) {
  int b = 2 << bundle_code;
  int p1 = d.prb0 + d.nprb - 1;
  bool admm = d.kind == ADMM;
  long cost = 0;
  int groups = 0;
  for (int g = d.prb0 / b; g <= p1 / b; ++g) {
    int lo = g * b > d.prb0 ? g * b : d.prb0;
    int hi = (g + 1) * b - 1 < p1 ? (g + 1) * b - 1 : p1;
    cost += portion_cost(hi - lo + 1, admm, d.iter);
    ++groups;
  }
  if (d.kind == AUTO) {
    int g = groups < budget ? groups : budget;
    cost += (long)g * (portion_cost(b, true, d.iter) - portion_cost(b, false, d.iter));
  }
  // drain term of the reference model
  mtr::Desc md;
  md.type = d.type, md.prb0 = d.prb0, md.nprb = d.nprb, md.kind = d.kind, md.iter = d.iter;
  mtr::TenantCfg cfg;
  cfg.bundle = bundle_code, cfg.admm_budget = budget;
  mtr::Sizes sz;
  sz.ant = kAnt, sz.lay = kLay, sz.ten = kTen;
  return cost + (long)mtr::drain_term(sz, md, cfg);
}

struct Bank {
  int state = 0;  // 0 empty, 1 building, 2 ready
  int tag = 0, kind = 0, layers = 0, mask = 0, bundle = 0, prb0 = 0, nprb = 0, refs = 0;
};

struct Tenant {
  Bank bank[2];
  int last = 0;
  // io
  int avail = 0;
  int rx_left = 0;        // vectors still to deliver for the receiving job
  int rx_jid = -1;
  bool rx_prev = false;
  int rx_feed_from = -1;  // symbol index from which vectors may flow
  bool feed = true;       // front end delivers vectors for this tenant
  bool eager = false;     // vectors flow before their symbol starts
  int eager_slot = -1;    // same, for the jobs of this slot only
  std::vector<std::pair<long, int>> given_log;  // (cycle, jid) of every vector delivered
  std::deque<int> open;   // open packets by jid
  std::set<int> begun[2];  // UL and DL jobs, by jid, that have had a batch since their packet opened
  std::deque<int> closed_q;
  std::deque<std::pair<int, int>> closed_pending;  // (ready cycle, jid/status)
  // completion bookkeeping
  std::deque<std::pair<int, int>> expect;  // (tag, status), status -1 means any
  std::vector<std::pair<int, long>> done_log;  // (tag, cycle) of every completion popped
  int est_timer = -1, est_jid = 0;
  bool est_prev = false;
  long ops = 0;
  // stimulus knobs and observations for the directed cases
  int feed_budget = -1;          // vectors still to deliver, -1 unlimited
  int given = 0;                 // vectors delivered to the receiving job
  int cut_after = -1;            // end the next receive after this many vectors
  int cut_status = 0;
  int est_block = -1;            // EST jobs of this slot never finish
  bool hold = false;             // software leaves the completion queue alone
  int feed_pct = 100;            // chance in percent that a vector arrives in a cycle
  int feed_burst = 1;            // vectors that can arrive in one cycle
  std::vector<int> opened;
  std::vector<std::pair<int, int>> terms;
  int rels = 0, cancels = 0;
  // ADMM slots as mtr_admm would report them, and the testbench's view of the reservations
  long busy_from[2] = {LONG_MAX, LONG_MAX}, busy_until[2] = {-1, -1};
  bool resv[2] = {false, false};
  int iter = 1;  // K of this tenant's ADMM jobs
  // DL side of io: layer ring, receive, packets
  int lavail = 0, lrx_left = 0, lrx_jid = -1;
  int lgiven = 0, lcut_after = -1, lcut_status = 0;  // layer receive cut short, as for UL
  bool lrx_prev = false, lfeed = true;
  std::deque<int> dopen_q;
  std::deque<std::pair<int, int>> dclosed_pending;
  std::vector<std::pair<int, int>> dterms;
  long dl_ops = 0;
  long starts = 0, tile_ops = 0, admm_ops = 0;
};

// A batch between its prefetch and its last op, with what the testbench expects of its ops.
struct PfBatch {
  int ten = 0, path = 0, aslot = 0, bank_kind = 0;
  bool slotted = false;
  bool job_start = false;  // sch_ap_pf_job_start
};

// Bind outcome from the activation rules: no ready bank, a bank that does not suit the job, or a match.
int bind_status(const Bank* bank, const Desc& d, int bundle) {
  if (!bank) return ST_NOT_READY;
  bool same = bank->kind == d.kind && bank->layers == d.layers && bank->mask == d.mask &&
              bank->bundle == bundle && d.prb0 >= bank->prb0 &&
              d.prb0 + d.nprb <= bank->prb0 + bank->nprb;
  return same ? ST_OK : ST_MALFORMED;
}

// Turn records from the scheduler checker, one per choice.
struct TurnRecord {
  long cycle = 0;
  int tenant = 0, requests = 0, round_end = 0, reserved = 0;
  int credit[kTen] = {}, quantum[kTen] = {};
};
std::vector<TurnRecord> turn_log;
TurnRecord turn_next;
const uint64_t* turn_clock = nullptr;

}  // namespace

extern "C" void mtr_sched_turn_credit(int tenant, int credit, int quantum) {
  if (tenant < 0 || tenant >= kTen) return;
  turn_next.credit[tenant] = credit;
  turn_next.quantum[tenant] = quantum;
}

long choice_cost_last = 0;
bool choice_drain_last = false;
bool choice_seen = false;
extern "C" void mtr_sched_choice(int, int, int cost, int, int drain) {
  choice_cost_last = cost;
  choice_drain_last = drain != 0;
  choice_seen = true;
}

// Choice of the current cycle before its edge, and the hold slots of each tenant.
int choice_now_tenant = -1;
bool choice_now_drain = false;
extern "C" void mtr_sched_choice_now(int tenant, int drain) {
  choice_now_tenant = tenant;
  choice_now_drain = drain != 0;
}
long hold_slots[kTen] = {};
extern "C" void mtr_sched_hold_slot(int tenant) {
  if (tenant >= 0 && tenant < kTen) ++hold_slots[tenant];
}

extern "C" void mtr_sched_turn_choice(int tenant, int requests, int round_end, int reserved) {
  turn_next.cycle = turn_clock ? (long)*turn_clock : 0;
  turn_next.tenant = tenant;
  turn_next.requests = requests;
  turn_next.round_end = round_end;
  turn_next.reserved = reserved;
  turn_log.push_back(turn_next);
}

int main(int argc, char** argv) {
  auto context = std::make_unique<VerilatedContext>();
  context->commandArgs(argc, argv);
  const char* seed_arg = context->commandArgsPlusMatch("seed=");
  const uint32_t seed = (seed_arg && *seed_arg) ? std::strtoul(seed_arg + 6, nullptr, 10) : 1;
  std::printf("mtr_sched ant %d lay %d ten %d seed %u\n", kAnt, kLay, kTen, seed);
  std::mt19937 rng(seed);
  auto dut = std::make_unique<Vmtr_sched>(context.get());

  Tenant ten[kTen];
  uint64_t cycle = 0;
  turn_clock = &cycle;
  bool force_stb = false;  // a strobe in the next cycle, whatever the count
  std::vector<std::pair<long, int>> late_log;  // (prefetch cycle, tenant) of AUTO records found ADMM
  long sym_index = 0;
  int slot = 255, sym = 13;
  int cyc_in_sym = 0;
  bool strobes = false;
  int pf_timer = -1, pf_ten = 0;
  int fault_ten = -1;  // the next prefetch of this tenant faults
  bool pf_faulting = false;
  bool shadow_full = false;
  bool pf_hold = false;  // apply reports its shadow set busy
  std::multimap<uint64_t, uint32_t> dm_pipe;
  // DRAIN MODEL: the testbench plays the drain of mtr_admm (owner of every free demapper cycle, net
  // drain counts) for the drain cases, from the ADMM detection section of the specification.
  bool drain_model = false;
  bool tready_low = false;  // another tenant's ADMM record holds the tile shadow set
  std::vector<mtr::DrainSlot> dslot(kTen * 2);
  long drain_from[kTen * 2];
  uint32_t dslot_meta[kTen * 2] = {};
  std::map<long, int> tile_slot;   // tile op cycle -> tenant x 2 + slot
  std::map<long, int> slot_owner;  // array slot -> owner tenant, -1 none, -2 MMSE op
  uint64_t drain_cnt_in = 0;
  uint32_t drain_aslot_in = 0;
  long egr_size[kTen], egr_room_set[kTen];
  int dslot_nvec[kTen * 2] = {};
  for (int i = 0; i < kTen * 2; ++i) drain_from[i] = LONG_MAX;
  for (int i = 0; i < kTen; ++i) egr_size[i] = 2000, egr_room_set[i] = 2000;
  std::vector<std::pair<long, int>> drain_turns;  // (choice cycle, tenant) of every drain turn
  std::vector<long> drain_len;
  std::function<void()> before_edge;  // runs after the inputs of a cycle settle, before its edge
  // ADMM neighbour: tile cycles claimed ahead, the tile shadow set and the batches in flight
  std::set<long> tile_cycles;
  long tile_free_at = 0;
  std::deque<long> tile_sets;  // loaded tile shadow sets in load order, each free from its cycle
  int tile_set_count = 1;      // tile shadow sets of the modelled array
  size_t tile_sets_most = 0;
  long choices_beside_wait = 0;  // ADMM or AUTO choices while another tenant's batch waits for its first tile op
  bool tready_last = true;
  // First tile op wait of mtr_admm: a tenant's level is high from the cycle after its batch start to
  // the cycle before the batch's first tile op, LONG_MAX until the tile ops are placed.
  long twait_start[kTen], twait_until[kTen];
  int twait_aslot[kTen] = {};
  for (int t = 0; t < kTen; ++t) twait_start[t] = -1, twait_until[t] = -1;
  auto tile_waiting = [&](int t, long c) {  // a started batch of t has not had its first tile op by c
    return twait_start[t] >= 0 && c >= twait_start[t] && (twait_until[t] == LONG_MAX || c <= twait_until[t] + 1);
  };
  auto place_tile_set = [&](long free_at) {
    for (long& f : tile_sets) {
      if (f == LONG_MAX) {
        f = free_at;
        break;
      }
    }
  };
  int pf_kind_now = 0;
  std::deque<PfBatch> pf_q;
  PfBatch cur_b;
  int cur_b_ops = 0, cur_b_nvec = 0;
  long tile_clash = 0;
  long job_starts = 0;  // first ops of batches that start a job
  long ul_prefetches = 0, dl_prefetches = 0;
  // DL FIFO: entries stored, writes on their way, and the drain toward dl_ant_m
  int dlq_stored = 0, dlq_max = 0, dlq_force = -1;
  bool dlq_drain = true;
  std::deque<long> dlq_writes;
  bool pf_done_seen = false;
  long last_accept = -1000;
  long op_cycles = 0, first_op = -1, last_op = -1;
  int bundle_code = 1;
  std::vector<std::pair<long, int>> pf_log;  // (choice cycle, tenant) of every prefetch
  std::vector<long> stb_log;                 // cycles with sym_stb
  int last_ev = -1;                          // event seen with the last push_done, tenant, source, code

  // CONFIGURATION
  auto configure = [&]() {
    dut->csr_ten_en = (1 << kTen) - 1;
    dut->csr_ten_rst = 0;
    dut->csr_ten_in_rst = 0;
    dut->csr_host_sym_cycles = kSymCycles;
    uint64_t rsv = 0, fbud = 0, base = 0, limit = 0, nprb = 0, bun = 0, kinds = 0, uld = 0, lead = 0,
             budget = 0;
    int part = (8 * kAnt * kLay) / kTen;
    for (int t = 0; t < kTen; ++t) {
      qset(rsv, 16 * t, 16, 2000);
      qset(fbud, 8 * t, 8, 40);
      qset(base, (kCmemAw + 1) * t, kCmemAw + 1, t * part);
      qset(limit, (kCmemAw + 1) * t, kCmemAw + 1, (t + 1) * part);
      qset(nprb, 9 * t, 9, 64);
      qset(bun, 2 * t, 2, bundle_code);
      qset(kinds, 4 * t, 4, 0x7);
      qset(uld, 16 * t, 16, 2 * kSymCycles);
      qset(lead, 16 * t, 16, 200);
      qset(budget, 8 * t, 8, 4);
    }
    dut->csr_host_rsv = rsv;
    dut->csr_host_fbud = fbud;
    dut->csr_host_cmem_base = base;
    dut->csr_host_cmem_limit = limit;
    dut->csr_cfg_nprb = nprb;
    dut->csr_cfg_bundle = bun;
    dut->csr_cfg_kinds = kinds;
    dut->csr_cfg_ul_deadline = uld;
    dut->csr_cfg_dl_lead = lead;
    dut->csr_cfg_admm_budget = budget;
  };
  auto set_rsv = [&](int t, int value) { qsetp(dut->csr_host_rsv, 16 * t, 16, value); };

  // ONE CLOCK CYCLE WITH NEIGHBOUR MODELS
  auto step = [&]() {
    // strobes
    bool sym_stb = false, slot_stb = false;
    if (force_stb || (strobes && ++cyc_in_sym >= kSymCycles)) {
      force_stb = false;
      cyc_in_sym = 0;
      sym_stb = true;
      slot_stb = (sym == 13);
    }
    dut->sym_stb = sym_stb;
    dut->slot_stb = slot_stb;
    if (sym_stb) stb_log.push_back((long)cycle);

    // io inputs
    uint64_t avail = 0, room = 0;
    uint32_t rx_done = 0, lrx_done = 0;
    uint64_t rx_status = 0, lrx_status = 0;
    for (int t = 0; t < kTen; ++t) {
      qset(avail, 12 * t, 12, ten[t].avail);
      qset(room, 13 * t, 13, egr_room_set[t]);
    }
    dut->io_sch_avail = avail;
    dut->io_sch_egr_room = room;

    // closed reports, one per cycle
    dut->io_sch_closed_valid = 0;
    for (int t = 0; t < kTen; ++t) {
      if (!ten[t].closed_pending.empty() && ten[t].closed_pending.front().first <= (long)cycle) {
        int v = ten[t].closed_pending.front().second;
        ten[t].closed_pending.pop_front();
        dut->io_sch_closed_valid = 1;
        dut->io_sch_closed_tenant = t;
        dut->io_sch_closed_jid = v & 15;
        dut->io_sch_closed_status = v >> 4;
        break;
      }
    }

    // filter pipeline
    dut->flt_sch_est_done = 0;
    for (int t = 0; t < kTen; ++t) {
      if (ten[t].est_timer == 0) {
        dut->flt_sch_est_done = 1;
        dut->flt_sch_est_tenant = t;
        dut->flt_sch_est_jid = ten[t].est_jid;
        dut->flt_sch_est_nfloor = 3;
        dut->flt_sch_est_fault = 0;
        ten[t].est_timer = -1;
        break;
      }
    }

    // apply prefetch
    dut->ap_sch_pf_done = (pf_timer == 0);
    dut->ap_sch_pf_fault = (pf_timer == 0) && pf_faulting;
    dut->ap_sch_pf_ready = (pf_timer < 0) && !shadow_full && !pf_hold;
    dut->ap_sch_pf_kind = pf_kind_now;
    while (!tile_sets.empty() && (long)cycle >= tile_sets.front()) tile_sets.pop_front();
    dut->ap_sch_pf_tready = ((int)tile_sets.size() < tile_set_count) && !tready_low;
    {
      uint32_t level = 0;
      for (int t = 0; t < kTen; ++t)
        if (twait_start[t] >= 0 && (long)cycle > twait_start[t] && (long)cycle <= twait_until[t]) level |= 1u << t;
      dut->adm_sch_tile_wait = level;
    }
    {
      uint32_t busy = 0;
      for (int t = 0; t < kTen; ++t)
        for (int k = 0; k < 2; ++k)
          if ((long)cycle >= ten[t].busy_from[k] && (long)cycle <= ten[t].busy_until[k]) busy |= 1u << (2 * t + k);
      dut->adm_sch_slot_busy = busy;
    }
    dut->adm_sch_tile_next = tile_cycles.count((long)cycle + 1) ? 1 : 0;

    // DL FIFO, layer rings and DL close reports
    while (!dlq_writes.empty() && dlq_writes.front() <= (long)cycle) dlq_writes.pop_front(), dlq_stored++;
    {
      int reserved = 0;
      for (int t = 0; t < kTen; ++t) reserved += (int)ten[t].dopen_q.size();
      dlq_max = std::max(dlq_max, dlq_stored + reserved);
      int room = std::max(0, kDlqDepth - dlq_stored - reserved);
      dut->io_sch_dlq_room = dlq_force >= 0 ? dlq_force : room;
      if (dlq_drain && dlq_stored > 0) dlq_stored--;
      uint64_t lav = 0;
      for (int t = 0; t < kTen; ++t) qset(lav, 12 * t, 12, ten[t].lavail);
      dut->io_sch_lavail = lav;
      dut->io_sch_dclosed_valid = 0;
      for (int t = 0; t < kTen; ++t) {
        if (!ten[t].dclosed_pending.empty() && ten[t].dclosed_pending.front().first <= (int)cycle) {
          int v = ten[t].dclosed_pending.front().second;
          ten[t].dclosed_pending.pop_front();
          dut->io_sch_dclosed_valid = 1;
          dut->io_sch_dclosed_tenant = t;
          dut->io_sch_dclosed_jid = v & 15;
          dut->io_sch_dclosed_status = v >> 4;
          break;
        }
      }
    }

    // demapper output
    dut->dm_io_valid = 0;
    while (!dm_pipe.empty() && dm_pipe.begin()->first < cycle) dm_pipe.erase(dm_pipe.begin());
    if (!dm_pipe.empty() && dm_pipe.begin()->first == cycle) {
      dut->dm_io_valid = 1;
      dut->dm_io_meta = dm_pipe.begin()->second;
      dm_pipe.erase(dm_pipe.begin());
    }
    dut->adm_sch_drain_cnt = drain_cnt_in;
    dut->adm_sch_drain_aslot = drain_aslot_in;
    {
      uint64_t es = 0;
      for (int t = 0; t < kTen; ++t) qset(es, 13 * t, 13, egr_size[t]);
      dut->csr_host_egr_size = es;
    }

    // cmem answers depend on the request of this cycle
    dut->eval();
    dut->cm_sch_claim_ok = 0;
    dut->cm_sch_bind_ok = 0;
    if (dut->sch_cm_claim_valid) {
      Tenant& tt = ten[dut->sch_cm_claim_tenant];
      int pick = -1;
      for (int b = 0; b < 2; ++b)
        if (tt.bank[b].refs == 0 && tt.bank[b].state == 0 && pick < 0) pick = b;
      for (int b = 0; b < 2; ++b)
        if (tt.bank[b].refs == 0 && tt.bank[b].state == 2 && pick < 0 && b != tt.last) pick = b;
      if (pick >= 0) {
        dut->cm_sch_claim_ok = 1;
        dut->cm_sch_claim_bank = pick;
        dut->cm_sch_claim_base = dut->sch_cm_claim_tenant * kPart + pick * (kPart / 2);
        Bank& bk = tt.bank[pick];
        bk = Bank();
        bk.state = 1;
        bk.tag = dut->sch_cm_claim_slot;
        bk.kind = dut->sch_cm_claim_kind;
        bk.layers = dut->sch_cm_claim_layers;
        bk.mask = dut->sch_cm_claim_mask;
        bk.bundle = dut->sch_cm_claim_bundle;
        bk.prb0 = dut->sch_cm_claim_prb0;
        bk.nprb = dut->sch_cm_claim_nprb;
      }
    }
    if (dut->sch_cm_bind_valid) {
      Tenant& tt = ten[dut->sch_cm_bind_tenant];
      int s = dut->sch_cm_bind_slot, pick = -1;
      for (int b = 0; b < 2; ++b) {
        const Bank& bk = tt.bank[b];
        if (bk.state == 2 && ((s - bk.tag) & 255) < 128) {
          if (pick < 0 || ((bk.tag - tt.bank[pick].tag) & 255) < 128) pick = b;
        }
      }
      if (pick >= 0) {
        Bank& bk = tt.bank[pick];
        bk.refs++;
        dut->cm_sch_bind_ok = 1;
        dut->cm_sch_bind_bank = pick;
        dut->cm_sch_bind_base = dut->sch_cm_bind_tenant * kPart + pick * (kPart / 2);
        dut->cm_sch_bind_kind = bk.kind;
        dut->cm_sch_bind_layers = bk.layers;
        dut->cm_sch_bind_mask = bk.mask;
        dut->cm_sch_bind_bundle = bk.bundle;
        dut->cm_sch_bind_prb0 = bk.prb0;
        dut->cm_sch_bind_nprb = bk.nprb;
      }
    }
    dut->eval();

    // outputs seen at this edge
    if (dut->sch_cm_ready_valid) {
      Tenant& tt = ten[dut->sch_cm_ready_tenant];
      tt.bank[dut->sch_cm_ready_bank].state = 2;
      tt.last = dut->sch_cm_ready_bank;
    }
    if (dut->sch_cm_cancel_valid) {
      ten[dut->sch_cm_cancel_tenant].bank[dut->sch_cm_cancel_bank].state = 0;
      ten[dut->sch_cm_cancel_tenant].cancels++;
    }
    if (dut->sch_cm_rel_valid) {
      ten[dut->sch_cm_rel_tenant].rels++;
      Bank& bk = ten[dut->sch_cm_rel_tenant].bank[dut->sch_cm_rel_bank];
      if (bk.refs > 0) bk.refs--;
    }
    if (dut->sch_csr_ev_valid && dut->sch_csr_ev_src == 0)
      last_ev = (dut->sch_csr_ev_tenant << 8) | (dut->sch_csr_ev_src << 4) | dut->sch_csr_ev_code;
    if (dut->sch_ap_pf_drop) shadow_full = false;
    if (dut->sch_ap_pf_valid) {
      check(pf_timer < 0, "prefetch while busy", pf_timer, -1);
      check(!shadow_full, "prefetch over a waiting record", 1, 0);
      check((long)cycle - last_accept >= kDmGap, "prefetch accepts too close for the demapper",
            (long)cycle - last_accept, kDmGap);
      last_accept = (long)cycle;
      pf_timer = kPfLatency;
      pf_ten = dut->sch_ap_pf_tenant;
      pf_log.push_back({(long)cycle - 1, pf_ten});
      {
        Tenant& tt = ten[pf_ten];
        int off = (int)dut->sch_ap_pf_addr - pf_ten * kPart;
        int bank = off >= kPart / 2 ? 1 : 0;
        PfBatch b;
        b.ten = pf_ten;
        b.bank_kind = tt.bank[bank].kind;
        b.aslot = dut->sch_ap_pf_aslot;
        b.slotted = b.bank_kind == ADMM || b.bank_kind == AUTO;
        int rec = (off - bank * (kPart / 2)) / kRecWords;
        bool admm = b.bank_kind == ADMM || (b.bank_kind == AUTO && (rec & 1));
        b.path = admm ? 1 : (b.bank_kind == ZF ? 2 : 0);
        b.job_start = dut->sch_ap_pf_job_start;
        // the direction follows the bank of the record, a ZF bank serving a DL job only
        const bool dl_bank = b.bank_kind == ZF;
        check(dut->sch_ap_pf_ul == !dl_bank, "prefetch direction from the bank", dut->sch_ap_pf_ul, !dl_bank);
        (dl_bank ? dl_prefetches : ul_prefetches)++;
        pf_kind_now = admm ? ADMM : MMSE;
        if (admm && b.bank_kind == AUTO) late_log.push_back({(long)cycle, pf_ten});
        if (admm) pf_timer += kSlotWords;
        // The choice was made in the previous cycle, against the slots and flags of that cycle.
        long c = (long)cycle - 1;
        bool used[2];
        for (int k = 0; k < 2; ++k) used[k] = tt.resv[k] || (c >= tt.busy_from[k] && c <= tt.busy_until[k]);
        if (b.slotted) {
          check(tready_last, "ADMM or AUTO choice with the tile shadow set busy", 0, 1);
          check(!tile_waiting(pf_ten, c), "ADMM or AUTO choice while a batch of the tenant waits for its first tile op",
                c - twait_start[pf_ten], -1);
          for (int u = 0; u < kTen; ++u) choices_beside_wait += (u != pf_ten) && tile_waiting(u, c);
          check(!used[b.aslot], "ADMM choice of a slot in use", b.aslot, -1);
          if (b.bank_kind == AUTO) check(!used[0] && !used[1], "AUTO choice with a slot in use", used[0] + used[1], 0);
          tt.resv[b.aslot] = true;
        } else if (b.bank_kind == MMSE) {
          check(!used[0] && !used[1], "MMSE choice before the tenant's ADMM batches drained", used[0] + used[1], 0);
        }
        if (admm) tile_sets.push_back(LONG_MAX), tile_sets_most = std::max(tile_sets_most, tile_sets.size());
        pf_q.push_back(b);
      }
      shadow_full = false;
      pf_faulting = (pf_ten == fault_ten);
      if (pf_faulting) fault_ten = -1;
    }
    if (dut->ap_sch_pf_done && !dut->ap_sch_pf_fault) pf_done_seen = true;
    if (dut->ap_sch_pf_done && !pf_q.empty() && pf_q.back().slotted && pf_q.back().path == 0)
      ten[pf_q.back().ten].resv[pf_q.back().aslot] = false;
    tready_last = dut->ap_sch_pf_tready;
    if (dut->sch_ap_pf_drop && !pf_q.empty()) {
      if (pf_q.back().slotted) ten[pf_q.back().ten].resv[pf_q.back().aslot] = false;
      if (pf_q.back().path == 1 && !tile_sets.empty()) tile_sets.pop_back();
      pf_q.pop_back();
    }
    if (dut->sch_ap_op_valid && tile_cycles.count((long)cycle)) tile_clash++;
    if (dut->sch_adm_start_valid)
      check(dut->sch_ap_op_valid && ((dut->sch_ap_op_meta >> 13) & 1) && ((dut->sch_ap_op_meta >> 16) & 3) == 1,
            "batch start only with a first matched-filter op", 0, 1);
    if (dut->sch_ap_op_valid) {
      uint32_t meta = dut->sch_ap_op_meta;
      int t = meta & 3;
      int path = (meta >> 16) & 3, aslot = (meta >> 18) & 1;
      const bool dl_op = path == 2;
      if (dl_op)
        check(dut->sch_io_lrd_valid && dut->sch_io_lrd_tenant == t, "layer pop with DL op", 0, 1);
      else
        check(dut->sch_io_rd_valid && dut->sch_io_rd_tenant == t, "pop with op", 0, 1);
      if (meta & (1 << 13)) {
        check(pf_done_seen, "first op before pf_done", 0, 1);
        check((long)cycle - last_accept >= kDmFirst, "first op before the demapper parameters",
              (long)cycle - last_accept, kDmFirst);
        pf_done_seen = false;
        shadow_full = false;
        if (!pf_q.empty()) cur_b = pf_q.front(), pf_q.pop_front();
        cur_b_ops = 0;
        check(cur_b.ten == t, "first op of the prefetched tenant", t, cur_b.ten);
        {
          // The prefetch marks the first batch of a job, whatever ids came before it.
          const int jid = (meta >> 2) & 15;
          std::set<int>& begun = ten[t].begun[dl_op ? 1 : 0];
          const bool first_batch = begun.count(jid) == 0;
          check(cur_b.job_start == first_batch, "prefetch job start at the first batch of a job", cur_b.job_start,
                first_batch);
          begun.insert(jid);
          job_starts += first_batch;
        }
        if (path == 1) {
          Tenant& tt = ten[t];
          check(dut->sch_adm_start_valid && dut->sch_adm_start_tenant == t && dut->sch_adm_start_aslot == aslot,
                "batch start with the first matched-filter op", dut->sch_adm_start_valid, 1);
          check((int)dut->sch_adm_start_iter == tt.iter, "batch start K", dut->sch_adm_start_iter, tt.iter);
          uint32_t sm = dut->sch_adm_start_meta;
          check((sm & 0x1FFF) == (meta & 0x1FFF) && ((sm >> 16) & 3) == 1 && ((sm >> 18) & 1) == (uint32_t)aslot,
                "batch start meta", sm, meta);
          check(!((long)cycle >= tt.busy_from[aslot] && (long)cycle <= tt.busy_until[aslot]), "start in a busy slot",
                aslot, -1);
          tt.busy_from[aslot] = (long)cycle + 1;
          tt.busy_until[aslot] = LONG_MAX;
          dslot_meta[t * 2 + aslot] = dut->sch_adm_start_meta;
          tt.resv[aslot] = false;
          tt.starts++;
          twait_start[t] = (long)cycle;
          twait_until[t] = LONG_MAX;
          twait_aslot[t] = aslot;
          cur_b_nvec = dut->sch_adm_start_nvec;
        }
      }
      check(path == cur_b.path, "op path from the record kind", path, cur_b.path);
      if (path == 1) check(aslot == cur_b.aslot, "op ADMM slot", aslot, cur_b.aslot);
      cur_b_ops++;
      if (path == 1) ten[t].admm_ops++;
      if (path == 1 && (meta & (1 << 14))) {
        // matched-filter results land 9 cycles on, then the iterations and the drain of this batch
        Tenant& tt = ten[t];
        check(cur_b_ops == cur_b_nvec, "matched-filter ops of the batch", cur_b_ops, cur_b_nvec);
        int ntile = (cur_b_ops + kTiles - 1) / kTiles, len = std::max(12, ntile);
        long base = std::max((long)cycle + kDmLatency + 2, tile_free_at);
        for (int i = 0; i < tt.iter; ++i)
          for (int j = 0; j < ntile; ++j) {
            tile_cycles.insert(base + i * len + j);
            tile_slot[base + i * len + j] = t * 2 + cur_b.aslot;
          }
        tt.tile_ops += (long)tt.iter * ntile;
        tile_free_at = base + (long)(tt.iter - 1) * len + ntile;
        place_tile_set(base + 1);
        twait_until[t] = base - 1;
        if (drain_model) {
          drain_from[t * 2 + cur_b.aslot] = tile_free_at - 1 + 11;
          dslot_nvec[t * 2 + cur_b.aslot] = cur_b_ops;
          dslot[t * 2 + cur_b.aslot].tile_ops = tt.iter * ntile;
          dslot[t * 2 + cur_b.aslot].left = 0;
        } else {
          tt.busy_until[cur_b.aslot] = tile_free_at + 7 + cur_b_ops;
        }
      }
      if (!dl_op) {
        check(ten[t].avail > 0, "pop of an empty ring", ten[t].avail, 1);
        ten[t].avail--;
        ten[t].ops++;
        op_cycles++;
        if (first_op < 0) first_op = cycle;
        last_op = cycle;
        if (!(drain_model && path == 1)) dm_pipe.insert({cycle + kDmLatency, meta});
      }
      if (!dl_op && (meta & (1 << 15))) {
        int jid = (meta >> 2) & 15;
        if (!ten[t].open.empty() && ten[t].open.front() == jid) {
          ten[t].open.pop_front();
          ten[t].closed_pending.push_back({(int)cycle + kDmLatency + kCloseLatency, jid | (ST_OK << 4)});
        }
      }
    }
    if (dut->sch_io_skip_valid) {
      int t = dut->sch_io_skip_tenant;
      check((int)dut->sch_io_skip_cnt <= ten[t].avail, "skip beyond ring", dut->sch_io_skip_cnt, ten[t].avail);
      ten[t].avail -= dut->sch_io_skip_cnt;
    }
    check(!(dut->sch_io_rd_valid && dut->sch_io_lrd_valid), "one ring pop per cycle", 1, 0);
    if (dut->sch_ap_op_valid) {
      bool dl = ((dut->sch_ap_op_meta >> 16) & 3) == 2;
      check(dl == (bool)dut->sch_io_lrd_valid, "DL op with a layer pop", dut->sch_io_lrd_valid, dl);
    }
    if (dut->sch_io_lrd_valid) {
      int t = dut->sch_io_lrd_tenant;
      uint32_t meta = dut->sch_ap_op_meta;
      check(ten[t].lavail > 0, "pop of an empty layer ring", ten[t].lavail, 1);
      ten[t].lavail--;
      ten[t].dl_ops++;
      dlq_writes.push_back((long)cycle + 10);
      if (meta & (1 << 15)) {
        int jid = (meta >> 2) & 15;
        if (!ten[t].dopen_q.empty() && ten[t].dopen_q.front() == jid) {
          ten[t].dopen_q.pop_front();
          ten[t].dclosed_pending.push_back({(int)cycle + 12, jid | (ST_OK << 4)});
        }
      }
    }
    if (dut->sch_io_lskip_valid) {
      int t = dut->sch_io_lskip_tenant;
      check((int)dut->sch_io_lskip_cnt <= ten[t].lavail, "layer skip beyond ring", dut->sch_io_lskip_cnt, ten[t].lavail);
      ten[t].lavail -= dut->sch_io_lskip_cnt;
    }
    if (dut->sch_io_dterm_valid) {
      int t = dut->sch_io_dterm_tenant, jid = dut->sch_io_dterm_jid;
      ten[t].dterms.push_back({jid, (int)dut->sch_io_dterm_status});
      if (!ten[t].dopen_q.empty() && ten[t].dopen_q.front() == jid) {
        ten[t].dopen_q.pop_front();
        ten[t].dclosed_pending.push_back({(int)cycle + 3, jid | (dut->sch_io_dterm_status << 4)});
      }
    }
    if (dut->sch_io_term_valid) {
      int t = dut->sch_io_term_tenant, jid = dut->sch_io_term_jid;
      ten[t].terms.push_back({jid, (int)dut->sch_io_term_status});
      if (!ten[t].open.empty() && ten[t].open.front() == jid) {
        ten[t].open.pop_front();
        ten[t].closed_pending.push_back({(int)cycle + 3, jid | (dut->sch_io_term_status << 4)});
      }
    }
    for (int t = 0; t < kTen; ++t) {
      bool gate = ((dut->csr_ten_rst | dut->csr_ten_in_rst) >> t) & 1;
      if (gate) {
        ten[t].avail = 0;
        ten[t].open.clear();
        ten[t].closed_pending.clear();
        ten[t].rx_left = 0;
      }
      if ((dut->sch_io_open >> t) & 1) {
        ten[t].open.push_back(qfield(dut->sch_io_open_jid, 4 * t, 4));
        ten[t].begun[0].erase(qfield(dut->sch_io_open_jid, 4 * t, 4));
        ten[t].opened.push_back(qfield(dut->sch_io_open_jid, 4 * t, 4));
      }
      // The ingress matches the next job in the cycle of a receive report and while no current job is shown.
      bool next = ((dut->io_sch_rx_done | ~dut->sch_io_rx_act) >> t) & 1;
      bool act = ((next ? dut->sch_io_rx_next_act : dut->sch_io_rx_act) >> t) & 1;
      int jid = qfield(next ? dut->sch_io_rx_next_jid : dut->sch_io_rx_jid, 4 * t, 4);
      if (act && (!ten[t].rx_prev || jid != ten[t].rx_jid)) {
        ten[t].rx_left = qfield(next ? dut->sch_io_rx_next_nvec : dut->sch_io_rx_nvec, 12 * t, 12);
        ten[t].given = 0;
      }
      if (!act) ten[t].rx_left = 0;
      ten[t].rx_prev = act;
      ten[t].rx_jid = jid;
      // one vector per cycle per tenant once its symbol has started
      int rsym = qfield(next ? dut->sch_io_rx_next_sym : dut->sch_io_rx_sym, 4 * t, 4);
      int rslot = qfield(next ? dut->sch_io_rx_next_slot : dut->sch_io_rx_slot, 8 * t, 8);
      bool started = ten[t].eager || rslot == ten[t].eager_slot || (((slot - rslot) & 255) < 128 && (slot != rslot || sym >= rsym));
      for (int burst = 0; burst < ten[t].feed_burst; ++burst) {
      bool arrives = ten[t].feed_pct >= 100 || (int)(rng() % 100) < ten[t].feed_pct;
      if (act && ten[t].feed && arrives && ten[t].feed_budget != 0 && started && ten[t].rx_left > 0 && !gate) {
        ten[t].avail++;
        ten[t].given++;
        ten[t].given_log.push_back({(long)cycle, jid});
        if (ten[t].feed_budget > 0) ten[t].feed_budget--;
        if (ten[t].given == ten[t].cut_after) {
          rx_done |= 1u << t;
          qset(rx_status, 4 * t, 4, ten[t].cut_status);
          ten[t].rx_left = 0;
          ten[t].cut_after = -1;
        } else if (--ten[t].rx_left == 0) {
          rx_done |= 1u << t;
          qset(rx_status, 4 * t, 4, ST_OK);
        }
      }
      }
      if ((dut->sch_io_dopen >> t) & 1) {
        ten[t].dopen_q.push_back(qfield(dut->sch_io_dopen_jid, 4 * t, 4));
        ten[t].begun[1].erase(qfield(dut->sch_io_dopen_jid, 4 * t, 4));
      }
      if (gate) {
        ten[t].lavail = 0;
        ten[t].dopen_q.clear();
        ten[t].dclosed_pending.clear();
        ten[t].lrx_left = 0;
      }
      {
        // layer vectors arrive as soon as the DL job is shown, one per cycle
        bool lnext = ((dut->io_sch_lrx_done | ~dut->sch_io_lrx_act) >> t) & 1;
        bool lact = ((lnext ? dut->sch_io_lrx_next_act : dut->sch_io_lrx_act) >> t) & 1;
        int ljid = qfield(lnext ? dut->sch_io_lrx_next_jid : dut->sch_io_lrx_jid, 4 * t, 4);
        if (lact && (!ten[t].lrx_prev || ljid != ten[t].lrx_jid)) {
          ten[t].lrx_left = qfield(lnext ? dut->sch_io_lrx_next_nvec : dut->sch_io_lrx_nvec, 12 * t, 12);
          ten[t].lgiven = 0;
        }
        if (!lact) ten[t].lrx_left = 0;
        ten[t].lrx_prev = lact;
        ten[t].lrx_jid = ljid;
        if (lact && ten[t].lfeed && ten[t].lrx_left > 0 && !gate) {
          ten[t].lavail++;
          if (++ten[t].lgiven == ten[t].lcut_after) {
            lrx_done |= 1u << t;
            qset(lrx_status, 4 * t, 4, ten[t].lcut_status);
            ten[t].lrx_left = 0;
            ten[t].lcut_after = -1;
          } else if (--ten[t].lrx_left == 0) {
            lrx_done |= 1u << t;
          }
        }
      }
      bool est = (dut->sch_gr_est_act >> t) & 1;
      int ejid = qfield(dut->sch_gr_est_jid, 4 * t, 4);
      if (est && (!ten[t].est_prev || ejid != ten[t].est_jid)) {
        ten[t].est_jid = ejid;
        ten[t].est_timer = ((int)qfield(dut->sch_gr_est_slot, 8 * t, 8) == ten[t].est_block) ? -1 : 200;
      }
      if (!est && ten[t].est_timer > 0) ten[t].est_timer = -1;
      ten[t].est_prev = est;
      if (ten[t].est_timer > 0) ten[t].est_timer--;
    }
    // DRAIN MODEL
    if (drain_model) {
      const unsigned reset = dut->csr_ten_rst | dut->csr_ten_in_rst;
      for (int t = 0; t < kTen; ++t) {
        if (!((reset >> t) & 1)) continue;
        for (int k = 0; k < 2; ++k) {
          dslot[t * 2 + k] = mtr::DrainSlot();
          drain_from[t * 2 + k] = LONG_MAX;
          if (ten[t].busy_until[k] > (long)cycle) ten[t].busy_until[k] = (long)cycle;
        }
      }
      int owner = -1;
      auto ts = tile_slot.find((long)cycle);
      if (tile_cycles.count((long)cycle) && ts != tile_slot.end()) {
        owner = ts->second / 2;
        if (dslot[ts->second].tile_ops > 0) dslot[ts->second].tile_ops--;
        tile_slot.erase(ts);
      } else if (dut->sch_ap_op_valid && ((dut->sch_ap_op_meta >> 16) & 3) == 0) {
        owner = -2;
      } else if (dut->sch_adm_own_valid) {
        owner = dut->sch_adm_own_tenant;
      }
      slot_owner[(long)cycle] = owner;
      for (int i = 0; i < kTen * 2; ++i) {
        if (drain_from[i] <= (long)cycle) {
          dslot[i].left = dslot_nvec[i];
          dslot[i].since = cycle;
          drain_from[i] = LONG_MAX;
        }
      }
      // the demapper cycle of the slot 9 cycles back is given out now
      auto so = slot_owner.find((long)cycle - 8);
      if (so != slot_owner.end()) {
        if (so->second != -2) {
          const int pick = mtr::admm_drain_pick(dslot, so->second, reset);
          if (pick >= 0) {
            dm_pipe.insert({(uint64_t)so->first + kDmLatency, dslot_meta[pick]});
            if (--dslot[pick].left == 0) ten[pick / 2].busy_until[pick % 2] = (long)cycle;
          }
        }
        slot_owner.erase(so);
      }
      drain_cnt_in = 0;
      drain_aslot_in = 0;
      for (int t = 0; t < kTen; ++t) {
        int owned = 0;
        for (auto it = slot_owner.lower_bound((long)cycle - 7); it != slot_owner.end(); ++it)
          if (it->second == t) ++owned;
        int a = 0;
        const int n = mtr::admm_drain_count(dslot, t, owned, (reset >> t) & 1, &a);
        qset(drain_cnt_in, 6 * t, 6, n);
        drain_aslot_in |= (uint32_t)a << t;
      }
    }
    // A batch whose tenant is reset before its last matched-filter op still gets its first tile op.
    for (int t = 0; t < kTen; ++t) {
      if (((dut->csr_ten_rst >> t) & 1) && twait_start[t] >= 0 && twait_until[t] == LONG_MAX) {
        const long at = std::max((long)cycle + 2, tile_free_at);
        tile_cycles.insert(at);
        tile_slot[at] = t * 2 + twait_aslot[t];
        tile_free_at = at + 1;
        place_tile_set(at + 1);
        twait_until[t] = at - 1;
      }
    }
    while (!tile_cycles.empty() && *tile_cycles.begin() < (long)cycle) tile_cycles.erase(tile_cycles.begin());

    if (pf_timer >= 0) {
      if (pf_timer == 0) {
        shadow_full = !pf_faulting;
        pf_faulting = false;
      }
      pf_timer--;
    }

    if (before_edge) {
      dut->eval();
      before_edge();
    }
    const size_t turns_before = turn_log.size();
    choice_seen = false;
    dut->clk = 1;
    dut->eval();
    if (choice_seen && choice_drain_last) {
      check(turn_log.size() > turns_before, "turn record of a drain choice", turn_log.size() - turns_before, 1);
      drain_turns.push_back({(long)cycle, turn_log.back().tenant});
      drain_len.push_back(choice_cost_last);
    }
    dut->clk = 0;
    dut->io_sch_rx_done = rx_done;
    dut->io_sch_rx_status = rx_status;
    dut->io_sch_lrx_done = lrx_done;
    dut->io_sch_lrx_status = lrx_status;
    dut->csr_sch_push_valid = 0;
    dut->csr_sch_cq_pop = 0;
    dut->csr_ten_rst = 0;
    dut->eval();
    if (sym_stb) {
      sym_index++;
      if (slot_stb) {
        slot = (slot + 1) & 255;
        sym = 0;
      } else {
        sym++;
      }
    }
    cycle++;
    if (cycle > kWatchdog) {
      std::printf("FAIL watchdog at cycle %" PRIu64 "\n", cycle);
      std::exit(1);
    }
  };

  // PUSH AND COMPLETIONS
  std::function<void()> push_hook;  // runs once after the push cycle
  auto push = [&](int t, const Desc& d, bool reset_at_done = false) {
    uint32_t w0 = d.type | (d.tag << 8) | ((d.slot & 255) << 16) | (d.sym << 24);
    uint32_t w1 = d.prb0 | (d.nprb << 16);
    uint32_t w2 = d.mask | (d.layers << 8) | (d.kind << 16) | (d.mod << 20) | (d.iter << 24);
    dut->csr_sch_push_valid = 1;
    dut->csr_sch_push_tenant = t;
    dut->csr_sch_push_desc[0] = w0;
    dut->csr_sch_push_desc[1] = w1;
    dut->csr_sch_push_desc[2] = w2;
    last_ev = -1;
    int wait = 0;
    step();
    if (push_hook) {
      push_hook();
      push_hook = nullptr;
    }
    while (!dut->sch_csr_push_done) {
      step();
      if (++wait > 20) {
        std::printf("FAIL push_done missing\n");
        std::exit(1);
      }
    }
    check(wait == 5, "push latency", wait + 1, 6);
    if (reset_at_done) {
      // soft reset as mtr_csr drives it, starting in the push_done cycle
      dut->csr_ten_rst = 1u << t;
      dut->csr_ten_in_rst = 1u << t;
      dut->eval();
      check(!((dut->sch_csr_cnt_admit >> t) & 1), "no admission in the reset cycle", dut->sch_csr_cnt_admit, 0);
    }
    int err = dut->sch_csr_push_err;
    step();
    return err;
  };
  auto expect_push = [&](const char* name, int t, const Desc& d, int want, int status = ST_OK) {
    int got = push(t, d);
    check(got == want, name, got, want);
    if (got == VE_NONE) ten[t].expect.push_back({d.tag, status});
  };
  auto drain_cq = [&]() {
    for (int t = 0; t < kTen; ++t) {
      if (ten[t].hold) continue;
      uint32_t head = dut->sch_csr_cq_head[t];
      if (qfield(dut->sch_csr_cq_count, 5 * t, 5) > 0 && (head >> 31)) {
        int tag = head & 255, status = (head >> 8) & 15;
        if (ten[t].expect.empty()) {
          check(false, "completion without admission", tag, -1);
        } else {
          auto e = ten[t].expect.front();
          ten[t].expect.pop_front();
          ten[t].done_log.push_back({tag, (long)cycle});
          check(tag == e.first, "completion order (tag)", tag, e.first);
          if (e.second >= 0) check(status == e.second, "completion status", status, e.second);
          if (getenv("TB_TRACE") || (e.second >= 0 && status != e.second)) std::printf("cq t%d tag %d status %d cycle %lu slot %d sym %d +%d\n", t, tag, status, (unsigned long)cycle, slot, sym, cyc_in_sym);
        }
        dut->csr_sch_cq_pop = 1u << t;
        step();
        return true;
      }
    }
    return false;
  };
  auto run = [&](int cycles) {
    for (int i = 0; i < cycles; ++i) {
      if (!drain_cq()) step();
    }
  };

  // TURN CREDITS
  // A small credit model written from the arbitration rules replays every choice of a case: the
  // credits before it, the eligible tenants of the class being chosen, a round end with the
  // smallest common raise and the cap at the quantum, the turn and the charge. Every batch of
  // these cases holds 48 vectors.
  struct CreditJob {
    int rsv = 0;       // reservation once the batches are released
    int kind = MMSE;
    int iter = 1;
    int nprb = 0;      // no job when zero
    bool dl = false;   // a DL job of kind ZF instead of an UL job
  };
  auto quantum_of = [](int rsv) { return std::max(1, rsv >> 5); };
  // One choice among the requests of the class being chosen: the eligible tenants, a round end
  // when none is, and the turn. Returns the tenant, or -1 with no request.
  auto credit_choose = [&](long* credit, const long* quantum, int requests, int holder, bool& round_end) {
    int eligible = 0;
    for (int t = 0; t < kTen; ++t)
      if ((requests >> t & 1) && credit[t] > 0) eligible |= 1 << t;
    round_end = eligible == 0 && requests != 0;
    if (round_end) {
      int shift = 0;
      for (; shift < 8; ++shift) {
        bool any = false;
        for (int t = 0; t < kTen; ++t)
          if ((requests >> t & 1) && credit[t] + (quantum[t] << shift) > 0) any = true;
        if (any) break;
      }
      for (int t = 0; t < kTen; ++t) {
        credit[t] = std::min(quantum[t], credit[t] + (quantum[t] << shift));
        if ((requests >> t & 1) && credit[t] > 0) eligible |= 1 << t;
      }
    }
    if (holder >= 0 && (eligible >> holder & 1)) return holder;
    for (int k = 1; k <= kTen; ++k) {
      int u = ((holder < 0 ? kTen - 1 : holder) + k) % kTen;
      if (eligible >> u & 1) return u;
    }
    return -1;
  };
  auto batch_cost = [](int kind, int iter) {
    int v = 48;
    return std::max(v, kSpan) + (kind == ADMM ? tile_term(v, iter) : 0);
  };
  // Also counts the choices that round robin with a turn of one batch, the arbiter that the credits
  // replace, would have made otherwise from the same requests.
  int rr_differs = 0;
  auto replay_credits = [&](size_t first, const CreditJob* jobs, const char* name) {
    long credit[kTen];
    int holder = -1;
    rr_differs = 0;
    long batches = 0;
    for (int t = 0; t < kTen; ++t) batches += (jobs[t].nprb + 3) / 4;
    check((long)(turn_log.size() - first) == batches, "choices of the case", turn_log.size() - first, batches);
    if (turn_log.size() <= first) return 0;
    size_t late_next = 0;
    while (late_next < late_log.size() && late_log[late_next].first < turn_log[first].cycle) ++late_next;
    int rounds = 0;
    for (size_t i = first; i < turn_log.size(); ++i) {
      const TurnRecord& r = turn_log[i];
      for (; late_next < late_log.size() && late_log[late_next].first < r.cycle; ++late_next) {
        int t = late_log[late_next].second;
        if (i > first) credit[t] -= tile_term(48, jobs[t].iter);
      }
      for (int t = 0; t < kTen; ++t) {
        check(r.quantum[t] == quantum_of(jobs[t].rsv), "quantum from the reservation", r.quantum[t],
              quantum_of(jobs[t].rsv));
        if (i == first) credit[t] = r.credit[t];
        check(r.credit[t] == credit[t], "credit before a choice against the model", r.credit[t], credit[t]);
        check(credit[t] >= -(long)(std::max(48, kSpan) + tile_term(48, 8) - 1) && credit[t] <= r.quantum[t],
              "credit within its bounds", credit[t], r.quantum[t]);
      }
      if (r.credit[r.tenant] != credit[r.tenant]) {
        std::printf("%s: choice %zu at cycle %ld differs from the model\n", name, i - first, r.cycle);
        break;
      }
      long quantum[kTen];
      for (int t = 0; t < kTen; ++t) quantum[t] = quantum_of(jobs[t].rsv);
      bool round_end = false;
      long before[kTen];
      std::copy(credit, credit + kTen, before);
      int want = credit_choose(credit, quantum, r.requests, holder, round_end);
      // The first choice of a case may go to any eligible tenant, as the turn before it is not modeled.
      if (holder < 0) {
        std::copy(before, before + kTen, credit);
        int any = credit_choose(credit, quantum, r.requests, r.tenant, round_end);
        want = any;
      }
      rounds += round_end;
      check(r.round_end == (int)round_end, "round end against the model", r.round_end, round_end);
      check(r.tenant == want, "choice against the credit model", r.tenant, want);
      if (holder >= 0) {
        int rr = -1;
        for (int k = 1; k <= kTen && rr < 0; ++k)
          if (r.requests >> ((holder + k) % kTen) & 1) rr = (holder + k) % kTen;
        if (rr != r.tenant) ++rr_differs;
      }
      if (r.tenant != want) {
        std::printf("%s: choice %zu at cycle %ld, requests %x\n", name, i - first, r.cycle, r.requests);
        break;
      }
      holder = r.tenant;
      credit[r.tenant] -= batch_cost(jobs[r.tenant].kind, jobs[r.tenant].iter);
    }
    std::printf("%s: %zu choices, %d round ends, %d that a turn of one batch would not make\n", name,
                turn_log.size() - first, rounds, rr_differs);
    return rounds;
  };
  // Pushes the jobs, waits until every one receives, fills the rings at once with the prefetch
  // held, then releases the prefetch, at a strobe when asked. Returns the first turn record of the
  // batches, and the cycles of the first and last op of the case.
  auto credit_run = [&](const CreditJob* jobs, bool release_at_strobe, long& op_first, long& op_last,
                        long& op_count) {
    for (int t = 0; t < kTen; ++t) {
      ten[t].feed = false;
      set_rsv(t, 60000);
      ten[t].iter = jobs[t].iter;
    }
    while (!(sym == 2)) run(1);
    const int target = (slot + 1) & 255;
    int all = 0, all_dl = 0;
    for (int t = 0; t < kTen; ++t) {
      if (jobs[t].nprb == 0) continue;
      (jobs[t].dl ? all_dl : all) |= 1 << t;
      if (jobs[t].dl) qsetp(dut->csr_cfg_kinds, 4 * t, 4, 0xF);
      Desc est;
      est.type = EST, est.slot = target, est.prb0 = 0, est.nprb = jobs[t].nprb, est.layers = 4, est.tag = 170 + t;
      est.kind = jobs[t].dl ? ZF : jobs[t].kind, est.iter = jobs[t].iter;
      expect_push("est for the credit case", t, est, VE_NONE, ST_OK);
      Desc job;
      job.type = jobs[t].dl ? DL : UL, job.slot = target, job.sym = jobs[t].dl ? 1 : 0, job.prb0 = 0;
      job.nprb = jobs[t].nprb, job.layers = 4, job.mod = 3, job.tag = 174 + t;
      job.kind = jobs[t].dl ? ZF : jobs[t].kind, job.iter = jobs[t].iter;
      expect_push("job for the credit case", t, job, VE_NONE, ST_OK);
    }
    // Layer vectors flow as soon as a DL job shows, so the prefetch is held from here on.
    pf_hold = true;
    auto all_ready = [&]() {
      bool ready = (dut->sch_io_rx_act & all) == (uint32_t)all && (dut->sch_io_lrx_act & all_dl) == (uint32_t)all_dl;
      for (int t = 0; t < kTen; ++t)
        if ((all_dl >> t & 1) && ten[t].lavail < 12 * jobs[t].nprb) ready = false;
      return ready;
    };
    for (int i = 0; i < 20 * kSymCycles && !all_ready(); ++i) run(1);
    check(all_ready(), "jobs receiving for the credit case", dut->sch_io_rx_act & all, all);
    run(2);
    for (int t = 0; t < kTen; ++t) {
      set_rsv(t, jobs[t].rsv);
      ten[t].avail += ten[t].rx_left;
      ten[t].rx_left = 0;
    }
    dut->io_sch_rx_done = all;
    dut->io_sch_rx_status = 0;
    dut->eval();
    run(40);
    if (release_at_strobe) {
      // The choice waits for the prefetch port alone, which opens in the strobe cycle.
      while (cyc_in_sym > kSymCycles - 60) run(1);
      force_stb = true;
    }
    size_t first = turn_log.size();
    long ops_before = 0;
    for (int t = 0; t < kTen; ++t) ops_before += ten[t].ops + ten[t].dl_ops;
    pf_hold = false;
    first_op = -1;
    long total = 0;
    for (int t = 0; t < kTen; ++t) total += 12L * jobs[t].nprb;
    for (int i = 0; i < 40 * kSymCycles; ++i) {
      long ops = -ops_before;
      for (int t = 0; t < kTen; ++t) ops += ten[t].ops + ten[t].dl_ops;
      if (ops >= total) break;
      run(1);
    }
    op_first = first_op;
    op_last = last_op;
    op_count = -ops_before;
    for (int t = 0; t < kTen; ++t) op_count += ten[t].ops + ten[t].dl_ops;
    check(op_count == total, "ops of the credit case", op_count, total);
    for (int t = 0; t < kTen; ++t) ten[t].feed = true;
    for (int i = 0; i < 20 * kSymCycles; ++i) {
      bool pending = false;
      for (int t = 0; t < kTen; ++t) pending = pending || !ten[t].expect.empty();
      if (!pending) break;
      run(1);
    }
    for (int t = 0; t < kTen; ++t) {
      check(ten[t].expect.empty(), "credit case completions", ten[t].expect.size(), 0);
      qsetp(dut->csr_cfg_kinds, 4 * t, 4, 0x7);
    }
    return first;
  };
  // Without ADMM load every 48-vector batch runs back to back with the next, so the ops of a case
  // fill every cycle from its first op to its last.
  auto check_no_idle = [&](const char* name, long op_first, long op_last, long op_count) {
    check(op_last - op_first + 1 == op_count, name, op_last - op_first + 1, op_count);
  };

  auto strobe_choice_case = [&]() {
    CreditJob jobs[kTen];
    jobs[0].rsv = 2000, jobs[0].nprb = 16;
    jobs[1].rsv = 1000, jobs[1].nprb = 16;
    long f, l, n;
    size_t first = credit_run(jobs, true, f, l, n);
    check(first < turn_log.size(), "choices of the strobe case", turn_log.size() - first, 1);
    if (first >= turn_log.size()) return;
    const TurnRecord& r = turn_log[first];
    bool at_strobe = std::find(stb_log.begin(), stb_log.end(), r.cycle) != stb_log.end();
    check(at_strobe, "first choice in the strobe cycle", r.cycle, stb_log.empty() ? -1 : stb_log.back());
    check(r.reserved == 1, "reserved choice in the strobe cycle", r.reserved, 1);
    // The replay compares the credit at the next choice, which must show the charge.
    check(turn_log.size() - first >= 2, "a choice after the strobe choice", turn_log.size() - first, 2);
    replay_credits(first, jobs, "strobe_choice");
    check(rr_differs > 0, "choices that a turn of one batch would not make", rr_differs, 1);
    std::printf("strobe_choice: choice at cycle %ld reserved %d, credit %d then %d\n", r.cycle, r.reserved,
                r.credit[r.tenant], turn_log.size() - first >= 2 ? turn_log[first + 1].credit[r.tenant] : 0);
  };

  auto credit_debt_case = [&]() {
    CreditJob jobs[kTen];
    jobs[0].rsv = 320, jobs[0].nprb = 24;  // quantum 10
    jobs[1].rsv = 2000, jobs[1].nprb = 24;  // quantum 62
    long f, l, n;
    size_t first = credit_run(jobs, false, f, l, n);
    int rounds = replay_credits(first, jobs, "credit_debt");
    check(rr_differs > 0, "choices that a turn of one batch would not make", rr_differs, 1);
    // Tenant 0 pays its debt over several rounds while tenant 1 keeps being chosen.
    int run1 = 0, longest = 0;
    for (size_t i = first; i < turn_log.size(); ++i) {
      const TurnRecord& r = turn_log[i];
      if (r.tenant == 1 && (r.requests & 1)) longest = std::max(longest, ++run1);
      if (r.tenant == 0) run1 = 0;
    }
    check(longest >= 3, "small-quantum tenant passed over for its debt", longest, 3);
    check_no_idle("no idle cycle in the debt case", f, l, n);
    std::printf("credit_debt: %d round ends, tenant 1 chosen %d times in a row over tenant 0\n", rounds, longest);
  };

  auto credit_rsv20_case = [&]() {
    CreditJob alone[kTen];
    alone[0].rsv = 20, alone[0].nprb = 24;
    long f, l, n;
    size_t first = credit_run(alone, false, f, l, n);
    int rounds = replay_credits(first, alone, "credit_rsv20 alone");
    check_no_idle("no idle cycle with RSV 20 alone", f, l, n);
    std::printf("credit_rsv20: alone %ld ops in %ld cycles, %d round ends\n", n, l - f + 1, rounds);
    CreditJob mix[kTen];
    mix[0].rsv = 20, mix[0].nprb = 24;
    mix[1].rsv = 2000, mix[1].nprb = 24;
    mix[2].rsv = 640, mix[2].nprb = 16;
    mix[3].rsv = 1200, mix[3].nprb = 16;
    first = credit_run(mix, false, f, l, n);
    rounds = replay_credits(first, mix, "credit_rsv20 beside others");
    check(rr_differs > 0, "choices that a turn of one batch would not make", rr_differs, 1);
    check_no_idle("no idle cycle with RSV 20 beside others", f, l, n);
    std::printf("credit_rsv20: beside others %ld ops in %ld cycles, %d round ends\n", n, l - f + 1, rounds);
  };

  auto credit_q1_case = [&]() {
    CreditJob jobs[kTen];
    jobs[0].rsv = 40, jobs[0].nprb = 16;  // quantum 1
    jobs[1].rsv = 50, jobs[1].nprb = 16;  // quantum 1
    jobs[2].rsv = 3200, jobs[2].nprb = 16;  // quantum 100
    long f, l, n;
    size_t first = credit_run(jobs, false, f, l, n);
    int rounds = replay_credits(first, jobs, "credit_q1");
    check(rr_differs > 0, "choices that a turn of one batch would not make", rr_differs, 1);
    check_no_idle("no idle cycle at quantum one", f, l, n);
    std::printf("credit_q1: %ld ops in %ld cycles, %d round ends\n", n, l - f + 1, rounds);
  };

  // A DL-only ZF tenant beside an MMSE tenant with its whole job waiting. With the DL FIFO of two
  // DL batches and the op latency, the next DL batch passes the room test at every choice point,
  // so the DL tenant keeps its turn while its credit lasts.
  auto credit_dl_case = [&]() {
    CreditJob jobs[kTen];
    jobs[0].rsv = 4600, jobs[0].nprb = 16, jobs[0].dl = true;  // quantum 143
    jobs[1].rsv = 5700, jobs[1].nprb = 24;  // quantum 178
    long f, l, n;
    size_t first = credit_run(jobs, false, f, l, n);
    int rounds = replay_credits(first, jobs, "credit_dl");
    check(rr_differs > 0, "choices that a turn of one batch would not make", rr_differs, 1);
    int chosen = 0, longest = 0, run0 = 0, missed = 0;
    for (size_t i = first; i < turn_log.size(); ++i) {
      const TurnRecord& r = turn_log[i];
      const TurnRecord* prev = i > first ? &turn_log[i - 1] : nullptr;
      // After a DL choice, the DL tenant must be offering again while it has batches left.
      if (prev && prev->tenant == 0 && chosen < 4 && !(r.requests & 1)) ++missed;
      if (r.tenant == 0) {
        ++chosen;
        longest = std::max(longest, ++run0);
      } else {
        run0 = 0;
      }
    }
    check(missed == 0, "DL batch ready at the choice point after its own", missed, 0);
    check(longest >= 3, "DL tenant keeps its turn", longest, 3);
    check(dlq_max <= kDlqDepth + 2, "DL FIFO within its depth", dlq_max, kDlqDepth + 2);
    std::printf("credit_dl: %d DL choices, %d in a row, %d round ends, DL FIFO peak %d\n", chosen, longest, rounds,
                dlq_max);
  };

  // DRAIN TURNS
  // The testbench plays the drain of mtr_admm. Tenant 1 keeps an MMSE backlog, so that tenant 0's
  // drain only progresses in its own slots and turns. Expected offers come from the model's offer
  // rules, fed with what the testbench knows of tenant 0 (its count, candidate and room).
  auto drain_jobs = [&](int t, int kind, int prb0, int nprb, int iter, int mod, int sym_at, int tag, int target) {
    Desc est;
    est.type = EST, est.kind = kind, est.slot = target, est.prb0 = 0, est.nprb = 16, est.layers = kLay;
    est.tag = tag, est.iter = iter;
    if (sym_at == 0) expect_push("EST job of the drain case", t, est, VE_NONE, ST_OK);
    Desc ul = est;
    ul.type = UL, ul.sym = sym_at, ul.prb0 = prb0, ul.nprb = nprb, ul.iter = iter, ul.mod = mod, ul.tag = tag + 1;
    expect_push("UL job of the drain case", t, ul, VE_NONE, -1);
    return ul;
  };
  auto drain_start = [&](int target) {
    drain_model = true;
    for (int t = 0; t < kTen; ++t) set_rsv(t, 60000), ten[t].eager_slot = target;
    ten[0].iter = 1;
  };
  auto mmse_backlog = [&](int target, int sym_at, int tag) {
    Desc est;
    est.type = EST, est.kind = MMSE, est.slot = target, est.prb0 = 0, est.nprb = kFlowPrb, est.layers = kLay;
    est.tag = tag;
    if (sym_at == 0) expect_push("MMSE EST of the backlog", 1, est, VE_NONE, ST_OK);
    for (int k = 0; k < 2; ++k) {
      Desc ul = est;
      ul.type = UL, ul.sym = sym_at + k, ul.prb0 = 0, ul.nprb = kFlowPrb, ul.mod = 1, ul.tag = tag + 1 + k;
      expect_push("MMSE backlog", 1, ul, VE_NONE, -1);
    }
  };
  // Tenant 1 keeps every array slot busy: back-to-back MMSE batches, vectors in ahead of the array at
  // two per cycle and a quantum of 50, so tenant 0 drains only in its own slots and turns.
  auto mmse_busy = [&](int target, int tag) {
    const int jobs = (kAnt == 64) ? 4 : 8;
    set_rsv(1, 1600);
    ten[1].feed_burst = 2;
    ten[1].eager_slot = target;
    Desc est;
    est.type = EST, est.kind = MMSE, est.slot = target, est.prb0 = 0, est.nprb = kFlowPrb, est.layers = kLay;
    est.tag = tag;
    expect_push("MMSE EST of the busy neighbour", 1, est, VE_NONE, ST_OK);
    for (int k = 0; k < jobs; ++k) {
      Desc ul = est;
      ul.type = UL, ul.sym = k, ul.prb0 = 0, ul.nprb = kFlowPrb, ul.mod = 1, ul.tag = tag + 1 + k;
      expect_push("MMSE job of the busy neighbour", 1, ul, VE_NONE, -1);
    }
  };
  auto count_of = [&](int t) { return (int)qfield(drain_cnt_in, 6 * t, 6); };
  auto turns_of = [&](int t, long from) {
    int n = 0;
    for (const auto& d : drain_turns) n += (d.first >= from && d.second == t);
    return n;
  };
  auto finish = [&](const char* name) {
    for (int i = 0; i < 16 * kSymCycles; ++i) {
      bool pending = false;
      for (int t = 0; t < kTen; ++t) pending = pending || !ten[t].expect.empty();
      if (!pending) break;
      run(1);
    }
    for (int t = 0; t < kTen; ++t) check(ten[t].expect.empty(), name, ten[t].expect.size(), 0);
  };

  // A candidate of the draining batch's own ADMM job with a free slot offers no drain, also while
  // the tile shadow set is held for another tenant's record.
  auto drain_same_job_case = [&]() {
    while (!(sym == 2)) run(1);
    const int target = (slot + 1) & 255;
    drain_start(target);
    mmse_backlog(target, 0, 60);
    drain_jobs(0, ADMM, 0, 8, 1, 1, 0, 50, target);
    while (ten[0].starts < 1) run(1);
    const long from = (long)cycle;
    int window = 0, max_count = 0, offers = 0;
    tready_low = true;
    for (int i = 0; i < 600; ++i) {
      run(1);
      mtr::DrainOfferState st;
      st.count = count_of(0);
      st.same_job_free = !(ten[0].resv[0] || ten[0].resv[1]) &&
                         ((long)cycle > ten[0].busy_until[1] || (long)cycle > ten[0].busy_until[0]);
      st.batch_ready = false;
      offers += mtr::drain_offer(st) > 0;
      if (st.count > 0) ++window, max_count = std::max(max_count, st.count);
    }
    tready_low = false;
    const int turns = turns_of(0, from);
    check(window > 0, "drain count of the same job's batch shown", window, 1);
    check(turns == offers, "drain turns with the same job's batch waiting, against the model", turns, offers);
    check(turns == 0, "no drain turn for the same job's batch", turns, 0);
    finish("same-job drain case completions");
    std::printf("drain_same_job: %d cycles with count up to %d, %d drain turns while the next batch waited\n",
                window, max_count, turns);
  };

  // Room short for the next job's batch offers a drain only when the room test fails even against the
  // whole partition: none at 152 beats, an egress turn at 100.
  auto drain_room_case = [&]() {
    while (!(sym == 2)) run(1);
    const int target = (slot + 1) & 255;
    drain_start(target);
    mmse_backlog(target, 0, 70);
    mmse_backlog(target, 2, 73);
    const int sizes[2] = {152, 100};
    for (int k = 0; k < 2; ++k) {
      drain_jobs(0, ADMM, 0, 4, 1, 3, 2 * k, 80 + 4 * k, target);
      drain_jobs(0, ADMM, 4, 4, 1, 3, 2 * k + 1, 82 + 4 * k, target);
      while (ten[0].starts < 2 * k + 1) run(1);
      egr_size[0] = sizes[k];
      egr_room_set[0] = sizes[k] - 1;
      const long from = (long)cycle;
      int window = 0, offers = 0;
      for (int i = 0; i < 500 && ten[0].starts < 2 * k + 2; ++i) {
        run(1);
        mtr::DrainOfferState st;
        st.count = count_of(0);
        st.room_alone = true;
        st.size_short = sizes[k] < 152;
        offers += mtr::drain_offer(st) > 0;
        window += st.count > 0;
      }
      const int turns = turns_of(0, from);
      check(window > 0, "drain count shown with the room short", window, 1);
      if (offers == 0) check(turns == 0, "no drain turn with the room short at 152 beats", turns, 0);
      else check(turns >= 1, "egress turn with the room short at 100 beats", turns, 1);
      std::printf("drain_room: partition %d, %d cycles with a count, model offers in %d, %d drain turns\n", sizes[k],
                  window, offers, turns);
      egr_size[0] = 2000;
      egr_room_set[0] = 2000;
      finish("room drain case completions");
    }
  };

  // A job whose last two batches drain at once (48 then 12 vectors) takes two turns, within its term.
  auto drain_two_slots_case = [&]() {
    while (!(sym == 2)) run(1);
    const int target = (slot + 1) & 255;
    drain_start(target);
    mmse_busy(target, 90);
    const long from = (long)cycle;
    Desc ul = drain_jobs(0, ADMM, 0, 5, 1, 1, 0, 100, target);
    int both = 0;
    long shown_at = -1;
    std::vector<long> waits;
    // the job's completion can come before its drain ends, so the loop runs until both slots are empty
    auto draining = [&]() {
      return dslot[0].left > 0 || dslot[1].left > 0 || drain_from[0] != LONG_MAX || drain_from[1] != LONG_MAX;
    };
    for (int i = 0; i < 12 * kSymCycles && (!ten[0].expect.empty() || draining()); ++i) {
      run(1);
      both += dslot[0].left > 0 && dslot[1].left > 0;
      // wait of each turn from the first cycle its count shows
      if (count_of(0) > 0 && shown_at < 0) shown_at = (long)cycle;
      if (turns_of(0, from) > (int)waits.size()) {
        waits.push_back(shown_at >= 0 ? drain_turns.back().first - shown_at : -1);
        shown_at = -1;
      }
    }
    finish("two-slot drain case completions");
    mtr::Desc md;
    md.type = mtr::JOB_UL, md.prb0 = ul.prb0, md.nprb = ul.nprb, md.kind = mtr::KIND_ADMM, md.iter = 1;
    mtr::TenantCfg cfg;
    cfg.bundle = bundle_code;
    mtr::Sizes sz;
    sz.ant = kAnt, sz.lay = kLay, sz.ten = kTen;
    const long term = mtr::drain_term(sz, md, cfg);
    long spent = 0;
    int turns = 0;
    for (size_t i = 0; i < drain_turns.size(); ++i)
      if (drain_turns[i].first >= from && drain_turns[i].second == 0) spent += drain_len[i], ++turns;
    check(both > 0, "both slots of the job draining at once", both, 1);
    check(turns == 2, "two drain turns at the end of the job", turns, 2);
    check(spent <= term, "drain cycles of the job within its term", spent, term);
    std::printf("drain_two_slots: %d turns, %ld drain cycles against a term of %ld\n", turns, spent, term);
    for (size_t k = 0; k < waits.size(); ++k)
      std::printf("drain_two_slots: turn %zu chosen %ld cycles after its count showed\n", k + 1, waits[k]);
    ten[1].feed_burst = 1;
  };

  // A drain chosen in the cycle of the tenant's soft reset, then a drain turn cut by a soft reset
  // midway, then a new ADMM job of the tenant that must drain and complete.
  bool reset_on_drain = false;
  long reset_cycle = -1;
  before_edge = [&]() {
    if (reset_on_drain && choice_now_tenant == 0 && choice_now_drain) {
      dut->csr_ten_rst = 1;
      dut->csr_ten_in_rst = 1;
      reset_cycle = (long)cycle;
      reset_on_drain = false;
    }
  };
  auto hold_in_reset = [&](int cycles) {
    for (int i = 0; i < cycles; ++i) {
      dut->csr_ten_in_rst = 1;
      step();
    }
    dut->csr_ten_in_rst = 0;
  };
  auto drain_reset_case = [&]() {
    while (!(sym == 2)) run(1);
    int target = (slot + 1) & 255;
    drain_start(target);
    mmse_busy(target, 100);
    drain_jobs(0, ADMM, 0, 4, 1, 1, 0, 120, target);
    for (auto& e : ten[0].expect) e.second = -1;
    const long armed = (long)cycle;
    reset_on_drain = true;
    for (int i = 0; i < 14 * kSymCycles && reset_cycle < 0; ++i) run(1);
    reset_on_drain = false;
    check(reset_cycle >= 0, "drain chosen in the cycle of the soft reset", reset_cycle >= 0, 1);
    const bool drain_at_reset = !drain_turns.empty() && drain_turns.back().first == reset_cycle &&
                                drain_turns.back().second == 0 && turns_of(0, armed) == 1;
    check(drain_at_reset, "drain turn of the tenant chosen in its reset cycle", drain_at_reset, 1);
    const long slots_before = hold_slots[0];
    hold_in_reset(20);
    check(hold_slots[0] == slots_before, "hold slots of a drain chosen in the reset cycle", hold_slots[0] - slots_before,
          0);
    finish("drain chosen at reset completions");

    // a hold cut midway
    while (!(sym == 2)) run(1);
    target = (slot + 1) & 255;
    ten[0].eager_slot = target;
    mmse_busy(target, 110);
    drain_jobs(0, ADMM, 0, 4, 1, 1, 0, 130, target);
    const long from = (long)cycle;
    for (int i = 0; i < 14 * kSymCycles && turns_of(0, from) == 0; ++i) run(1);
    check(turns_of(0, from) == 1, "drain turn before the reset", turns_of(0, from), 1);
    const long length = drain_len.empty() ? 0 : drain_len.back();
    const long start = hold_slots[0];
    for (int i = 0; i < 200 && hold_slots[0] - start < 3; ++i) run(1);
    const long taken = hold_slots[0] - start;
    check(taken >= 1 && taken < length, "hold slots taken before the reset, fewer than its length", taken, 1);
    for (auto& e : ten[0].expect) e.second = -1;
    dut->csr_ten_rst = 1;
    dut->csr_ten_in_rst = 1;
    step();
    const long at_reset = hold_slots[0];
    check(at_reset - start - taken <= 1, "hold slot of the reset cycle", at_reset - start - taken, 1);
    hold_in_reset(20);
    check(hold_slots[0] == at_reset, "no hold slot of the tenant after its soft reset", hold_slots[0] - at_reset, 0);
    run(50);
    finish("drain cut midway completions");

    // a new job of the tenant drains in its own turn
    while (!(sym == 2)) run(1);
    target = (slot + 1) & 255;
    ten[0].eager_slot = target;
    const long again = (long)cycle;
    mmse_busy(target, 150);
    drain_jobs(0, ADMM, 0, 4, 1, 1, 0, 140, target);
    finish("drain after reset completions");
    check(turns_of(0, again) >= 1, "drain turn of the new job after the reset", turns_of(0, again), 1);
    std::printf("drain_reset: drain chosen at reset cycle %ld, hold cut after %ld of %ld slots, %d turns of the new job\n",
                reset_cycle, taken, length, turns_of(0, again));
    ten[1].feed_burst = 1;
  };

  // Two drain turns pending at once: tenant 2's turn moves behind the current batch, tenant 1's
  // turn is chosen into the committed position while it waits, then tenant 2's hold becomes current
  // first. Tenants 1 and 2 each run one ADMM batch, and the testbench then shows a count of three
  // for its slot, within the drain term of the job, tenant 1's once tenant 2's turn is chosen.
  // Tenant 3 keeps MMSE batches on the array.
  auto drain_hold_order_case = [&]() {
    while (!(sym == 2)) run(1);
    const int target = (slot + 1) & 255;
    const int len = 3;
    set_rsv(3, 1600);
    ten[3].feed_burst = 2;
    ten[3].eager_slot = target;
    Desc est;
    est.type = EST, est.kind = MMSE, est.slot = target, est.prb0 = 0, est.nprb = kFlowPrb, est.layers = kLay;
    est.tag = 160;
    expect_push("MMSE EST of the busy tenant", 3, est, VE_NONE, ST_OK);
    for (int k = 0; k < 6; ++k) {
      Desc ul = est;
      ul.type = UL, ul.sym = k, ul.prb0 = 0, ul.nprb = kFlowPrb, ul.mod = 1, ul.tag = 161 + k;
      expect_push("MMSE job of the busy tenant", 3, ul, VE_NONE, -1);
    }
    Desc admm[3];
    for (int t = 1; t <= 2; ++t) {
      ten[t].iter = 1;
      ten[t].eager_slot = target;
      admm[t] = drain_jobs(t, ADMM, 0, 1, 1, 1, 0, 170 + 4 * t, target);
    }
    for (int i = 0; i < 14 * kSymCycles && !(ten[1].starts > 0 && ten[2].starts > 0 && ten[3].ops >= 200); ++i) run(1);
    check(ten[1].starts > 0 && ten[2].starts > 0, "ADMM batches of tenants 1 and 2", ten[1].starts + ten[2].starts, 2);
    check(ten[3].ops >= 200, "MMSE ops of the busy tenant before the drains", ten[3].ops, 200);
    run(200);

    // the shown count stays within the drain term of the tenant's job
    mtr::Desc md;
    md.type = mtr::JOB_UL, md.prb0 = admm[1].prb0, md.nprb = admm[1].nprb, md.kind = mtr::KIND_ADMM, md.iter = 1;
    mtr::TenantCfg cfg;
    cfg.bundle = bundle_code;
    mtr::Sizes sz;
    sz.ant = kAnt, sz.lay = kLay, sz.ten = kTen;
    const long term = mtr::drain_term(sz, md, cfg);
    check(term >= len, "drain term of a one-PRB ADMM job", term, len);
    auto show = [&](int t, int count) {
      const int aslot = ten[t].busy_from[0] != LONG_MAX ? 0 : 1;
      qset(drain_cnt_in, 6 * t, 6, count);
      drain_aslot_in = (drain_aslot_in & ~(1u << t)) | ((uint32_t)aslot << t);
    };

    // tenant 2 first, then tenant 1 once tenant 2's turn is chosen
    const long from = (long)cycle;
    const long slots_before[2] = {hold_slots[1], hold_slots[2]};
    long chosen_at[2] = {-1, -1};
    bool both_pending = false;
    show(2, len);
    for (int i = 0; i < 4 * kSymCycles && (chosen_at[0] < 0 || hold_slots[1] - slots_before[0] < len); ++i) {
      run(1);
      if (chosen_at[1] < 0 && turns_of(2, from) > 0) {
        chosen_at[1] = drain_turns.back().first;
        show(2, 0);
        show(1, len);
      }
      if (chosen_at[0] < 0 && turns_of(1, from) > 0) {
        chosen_at[0] = drain_turns.back().first;
        show(1, 0);
        both_pending = hold_slots[2] == slots_before[1];
      }
    }
    check(chosen_at[1] >= 0 && chosen_at[0] > chosen_at[1], "drain turn of tenant 1 after that of tenant 2",
          chosen_at[0] - chosen_at[1], 1);
    check(both_pending, "tenant 1's turn chosen while tenant 2's hold waits", both_pending, 1);
    check(hold_slots[2] - slots_before[1] == len, "hold slots of tenant 2", hold_slots[2] - slots_before[1], len);
    check(hold_slots[1] - slots_before[0] == len, "hold slots of tenant 1", hold_slots[1] - slots_before[0], len);
    finish("hold order case completions");
    std::printf("drain_hold_order: turns chosen at %ld (tenant 2) and %ld (tenant 1), both pending: %d\n",
                chosen_at[1] - from, chosen_at[0] - from, both_pending);
    ten[3].feed_burst = 1;
  };

  // FIRST TILE OP WAIT
  // The array model has two tile shadow sets. Tenant 1 runs an ADMM job alone, and then tenants 1 and
  // 2 run ADMM jobs side by side. A batch is held while its tenant's batch before it waits for its
  // first tile op, also with a tile set free, and the other tenant's batch takes that set.
  auto tile_wait_case = [&]() {
    tile_set_count = 2;
    while (!(sym == 2)) run(1);
    const int target = (slot + 1) & 255;
    for (int t = 1; t <= 2; ++t) {
      set_rsv(t, 60000);
      ten[t].iter = 2;
      ten[t].eager_slot = target;
      Desc est;
      est.type = EST, est.kind = ADMM, est.slot = target, est.prb0 = 0, est.nprb = 16, est.layers = 4;
      est.iter = 2, est.tag = 180 + 8 * t;
      expect_push("EST job of the tile wait case", t, est, VE_NONE, ST_OK);
    }
    auto admm_job = [&](int t, int sym_at, int tag) {
      Desc ul;
      ul.type = UL, ul.slot = target, ul.sym = sym_at, ul.prb0 = 0, ul.nprb = 16, ul.layers = 4, ul.kind = ADMM;
      ul.iter = 2, ul.mod = 1, ul.tag = tag;
      expect_push("ADMM job of the tile wait case", t, ul, VE_NONE, ST_OK);
    };
    auto level_of = [&](int t) {
      return twait_start[t] >= 0 && (long)cycle > twait_start[t] && (long)cycle <= twait_until[t];
    };

    // alone: the next batch waits with the second tile set free
    admm_job(1, 0, 190);
    long held = 0;
    const long starts_alone = ten[1].starts;
    for (int i = 0; i < 16 * kSymCycles && !ten[1].expect.empty(); ++i) {
      run(1);
      held += level_of(1) && (int)tile_sets.size() < 2 && ten[1].avail >= 96;
    }
    check(ten[1].expect.empty(), "ADMM job of tenant 1 alone completes", ten[1].expect.size(), 0);
    check(held > 0, "cycles in which only the tenant's own wait holds its next ADMM batch", held, 1);
    const long alone = ten[1].starts - starts_alone;

    // side by side: each tenant's batch takes the set left free by the other's waiting batch
    const long beside_before = choices_beside_wait;
    tile_sets_most = 0;
    admm_job(1, 1, 191);
    admm_job(2, 1, 199);
    finish("tile wait case completions");
    const long beside = choices_beside_wait - beside_before;

    // one-PRB jobs of 12 vectors: the next choice can come in the cycle after a start, which the
    // tenant's own start covers before mtr_admm shows the level
    for (int k = 0; k < 4; ++k) {
      Desc ul;
      ul.type = UL, ul.slot = target, ul.sym = 2 + k, ul.prb0 = 4 * k, ul.nprb = 1, ul.layers = 4, ul.kind = ADMM;
      ul.iter = 2, ul.mod = 1, ul.tag = 192 + k;
      expect_push("one-PRB ADMM job of the tile wait case", 1, ul, VE_NONE, ST_OK);
    }
    finish("one-PRB tile wait case completions");
    check(beside > 0, "ADMM choices while the other tenant's batch waits for its first tile op", beside, 1);
    check((long)tile_sets_most == 2, "both tile shadow sets loaded at once", (long)tile_sets_most, 2);
    std::printf("tile_wait: %ld starts alone with %ld held cycles, %ld choices beside a waiting batch, %zu sets loaded\n",
                alone, held, beside, tile_sets_most);
    for (int t = 1; t <= 2; ++t) ten[t].iter = 1, ten[t].eager_slot = -1;
    tile_set_count = 1;
  };

  auto credit_late_auto_case = [&]() {
    CreditJob jobs[kTen];
    jobs[0].rsv = 100, jobs[0].kind = AUTO, jobs[0].iter = 8, jobs[0].nprb = 16;  // quantum 3
    jobs[1].rsv = 2000, jobs[1].nprb = 24;
    long f, l, n;
    size_t before = late_log.size();
    size_t first = credit_run(jobs, false, f, l, n);
    int rounds = replay_credits(first, jobs, "credit_late_auto");
    check(rr_differs > 0, "choices that a turn of one batch would not make", rr_differs, 1);
    // The AUTO tenant's own choice leaves its credit at or below zero, so its turn has passed on
    // when the tile ops are charged.
    check(late_log.size() - before >= 2, "AUTO records found ADMM", late_log.size() - before, 2);
    check(quantum_of(jobs[0].rsv) - batch_cost(AUTO, 8) <= 0, "AUTO turn passes on at its choice", 1, 0);
    std::printf("credit_late_auto: %zu late charges, %d round ends\n", late_log.size() - before, rounds);
  };

  // STROBE DURING ADMISSION
  // A job's interval is taken in its push cycle, and its charge must be the sum of every job
  // admitted to that interval before it, whichever stage of admission a sym_stb falls in. Each
  // trial fills interval x from the interval before the push, places the strobe at an offset of
  // -2 to +7 cycles from the push cycle, and pushes a job charged to x that exceeds R_T by one
  // cycle. Verdicts and the charges, read back through a refused and an admitted probe, come from
  // the model's admission rule. Four jobs: UL of the current symbol and DL of the next symbol at a
  // short lead (both charged to the push interval), DL of the next symbol at a lead of a whole
  // symbol (the interval before), and UL of the next symbol (the interval after).
  auto strobe_charge_case = [&]() {
    strobes = false;
    mtr::Sizes sz;
    sz.ant = kAnt, sz.lay = kLay, sz.ten = kTen;
    mtr::HostCfg host;
    host.sym_cycles = kSymCycles;
    mtr::TenantCfg cfg[kTen];
    mtr::AdmitState model;
    for (int t = 0; t < kTen; ++t) {
      cfg[t].nprb = 64, cfg[t].bundle = bundle_code, cfg[t].kinds = 0xF, cfg[t].admm_budget = 4;
      cfg[t].fbud = 40, cfg[t].cmem_base = t * kPart, cfg[t].cmem_limit = (t + 1) * kPart;
      qsetp(dut->csr_cfg_kinds, 4 * t, 4, 0xF);
    }
    auto rsv_of = [&](int t, long value) {
      set_rsv(t, (int)value);
      cfg[t].rsv = (uint16_t)value;
    };
    auto lead_of = [&](int t, int value) {
      qsetp(dut->csr_cfg_dl_lead, 16 * t, 16, value);
      cfg[t].dl_lead = (uint16_t)value;
    };
    auto model_desc = [](const Desc& d) {
      mtr::Desc m;
      m.type = d.type, m.tag = d.tag, m.slot = d.slot, m.sym = d.sym, m.prb0 = d.prb0, m.nprb = d.nprb;
      m.mask = d.mask, m.layers = d.layers, m.kind = d.kind, m.mod = d.mod, m.iter = d.iter;
      return m;
    };
    // Verdict at the current time, which charges the model when it admits.
    auto model_push = [&](int t, const Desc& d) {
      model.index = sym_index, model.slot = slot, model.sym = sym;
      model.queued = 0, model.unpopped = 0;
      return mtr::validate_push(sz, model_desc(d), cfg[t], host, model);
    };
    auto cost_of = [&](int t, const Desc& d) {
      const long own = job_cost(d, bundle_code, 4);
      const long want = mtr::job_cost(sz, model_desc(d), cfg[t]);
      check(own == want, "job cost of the strobe case against the model", own, want);
      return want;
    };
    auto charge_of = [&](long x) {
      auto it = model.charge.find(x);
      return it == model.charge.end() ? 0L : (long)it->second;
    };
    auto aim = [&](Desc& d, long x) {
      const long s = sym + (x - sym_index);
      d.slot = (slot + (int)(s / 14)) & 255;
      d.sym = (int)(s % 14);
    };
    int tag = 0;
    auto job = [&](int type, long x) {
      Desc d;
      d.type = type, d.kind = type == DL ? ZF : MMSE, d.prb0 = 0, d.nprb = 4, d.layers = 1;
      d.tag = 0x40 + (tag++ & 0x7F);
      aim(d, x);
      return d;
    };
    auto admitted = [&](int t, const Desc& d, int got) {
      if (got == VE_NONE) ten[t].expect.push_back({d.tag, -1});
    };
    // Push with sym_stb in cycle p + offset, p the push cycle. The model's verdict is taken at p.
    auto push_across = [&](int t, const Desc& d, int offset, int& want) {
      for (int c = -2; c < 0; ++c) {
        force_stb = c == offset;
        step();
      }
      want = model_push(t, d);
      dut->csr_sch_push_valid = 1;
      dut->csr_sch_push_tenant = t;
      dut->csr_sch_push_desc[0] = d.type | (d.tag << 8) | ((d.slot & 255) << 16) | (d.sym << 24);
      dut->csr_sch_push_desc[1] = d.prb0 | (d.nprb << 16);
      dut->csr_sch_push_desc[2] = d.mask | (d.layers << 8) | (d.kind << 16) | (d.mod << 20) | (d.iter << 24);
      int got = -1, done_at = -1;
      for (int c = 0; c <= 7; ++c) {
        force_stb = c == offset;
        step();
        if (dut->sch_csr_push_done) {
          check(done_at < 0, "one push_done", done_at, -1);
          done_at = c + 1;
          got = dut->sch_csr_push_err;
        }
      }
      check(done_at == 6, "push_done six cycles after the push", done_at, 6);
      return got;
    };

    const char* names[4] = {"UL of the push symbol", "DL at a short lead", "DL at a whole-symbol lead",
                            "UL of the next symbol"};
    int trials = 0, wrong = 0, probes = 0, wrong_probes = 0;
    for (int kind = 0; kind < 4; ++kind) {
      for (int offset = -2; offset <= 7; ++offset, ++trials) {
        const int t = trials % kTen;
        char what[160];
        while (sym > 9) {
          force_stb = true;
          run(20);
        }
        const long first = sym_index + 1;
        const long view = offset < 0 ? first + 1 : first;
        const long x = kind <= 1 ? view : kind == 2 ? view - 1 : view + 1;

        // fill interval x from the interval before the push
        rsv_of(t, 60000);
        Desc fill = job(UL, x);
        fill.nprb = 8 + trials % 5;
        int want = model_push(t, fill);
        int got = push(t, fill);
        check(want == VE_NONE && got == VE_NONE, "fill of the interval admitted", got, want);
        admitted(t, fill, got);
        run(30);
        force_stb = true;
        run(60);

        // the job, one cycle over R_T
        lead_of(t, kind == 2 ? kSymCycles : 200);
        Desc d = job(kind == 0 ? UL : kind == 3 ? UL : DL, kind == 0 ? view : view + 1);
        const long charged = charge_of(x);
        rsv_of(t, charged + cost_of(t, d) - 1);
        got = push_across(t, d, offset, want);
        std::snprintf(what, sizeof(what), "%s, strobe at %+d: verdict", names[kind], offset);
        check(want == VE_ADMIT, "the model refuses a job over a full interval", want, VE_ADMIT);
        check(got == want, what, got, want);
        if (got != want) {
          ++wrong;
          std::printf("strobe_charge: %s, strobe at %+d, interval charge %ld: code %d, model %d\n", names[kind], offset,
                      charged, got, want);
        }
        admitted(t, d, got);
        run(30);

        // the interval's charge, once the strobe has passed, where a push can still reach it
        const long now = sym_index;
        if (x >= now - 1) {
          Desc probe = x >= now ? job(UL, x) : job(DL, x + 2);
          lead_of(t, x >= now ? 200 : kSymCycles);
          const long sum = charge_of(x);
          const long cost = cost_of(t, probe);
          for (int fits = 0; fits <= 1; ++fits) {
            rsv_of(t, sum + cost - 1 + fits);
            want = model_push(t, probe);
            got = push(t, probe);
            check(want == (fits ? VE_NONE : VE_ADMIT), "model verdict of a probe", want, fits ? VE_NONE : VE_ADMIT);
            std::snprintf(what, sizeof(what), "%s, strobe at %+d: probe of the charge at R_T %ld", names[kind], offset,
                          sum + cost - 1 + fits);
            check(got == want, what, got, want);
            ++probes;
            if (got != want) {
              ++wrong_probes;
              std::printf("strobe_charge: %s, strobe at %+d, probe at R_T = charge %ld + cost %ld %s: code %d, model %d\n",
                          names[kind], offset, sum, cost, fits ? "" : "- 1", got, want);
            }
            admitted(t, probe, got);
            probe.tag = 0x40 + (tag++ & 0x7F);
            run(20);
          }
        }
        run(30);
      }
    }
    for (int t = 0; t < kTen; ++t) {
      lead_of(t, 200);
      rsv_of(t, 2000);
      qsetp(dut->csr_cfg_kinds, 4 * t, 4, 0x7);
    }
    finish("strobe case completions");
    std::printf("strobe_charge: %d pushes across a strobe, %d verdicts differ from the model, %d of %d probes differ\n",
                trials, wrong, wrong_probes, probes);
  };

  // RESET
  dut->clk = 0;
  dut->rst_n = 0;
  configure();
  for (int i = 0; i < 5; ++i) {
    dut->eval();
    dut->clk = 1;
    dut->eval();
    dut->clk = 0;
    dut->eval();
  }
  dut->rst_n = 1;
  step();

  // The turn-credit cases run on their own, each from a run with +case=NAME.
  const char* case_arg = context->commandArgsPlusMatch("case=");
  if (case_arg && *case_arg) {
    const std::string name = std::string(case_arg).substr(6);
    const std::vector<std::pair<std::string, std::function<void()>>> cases = {
        {"strobe_choice", strobe_choice_case},   {"credit_debt", credit_debt_case},
        {"credit_rsv20", credit_rsv20_case},     {"credit_q1", credit_q1_case},
        {"credit_late_auto", credit_late_auto_case}, {"credit_dl", credit_dl_case},
        {"drain_same_job", drain_same_job_case},   {"drain_room", drain_room_case},
        {"drain_two_slots", drain_two_slots_case}, {"drain_reset", drain_reset_case},
        {"drain_hold_order", drain_hold_order_case}, {"strobe_charge", strobe_charge_case},
        {"tile_wait", tile_wait_case}};
    bool known = false;
    strobes = true;
    while (!(slot == 0 && sym == 0)) step();
    for (const auto& c : cases) {
      if (c.first == name) {
        known = true;
        c.second();
      }
    }
    check(known, "known case", 0, 1);
    if (errors == 0) {
      std::printf("PASS mtr_sched %s ant %d lay %d (%" PRIu64 " cycles)\n", name.c_str(), kAnt, kLay, cycle);
      return 0;
    }
    std::printf("FAIL mtr_sched %s %" PRIu64 " errors\n", name.c_str(), errors);
    return 1;
  }

  // VALIDATION, EACH CODE
  strobes = true;
  while (!(slot == 0 && sym == 0)) step();
  {
    Desc d;
    d.type = UL, d.slot = 1, d.sym = 2, d.tag = 1;
    Desc x = d;
    x.type = 3;
    expect_push("VE_TYPE", 0, x, VE_TYPE);
    x = d, x.nprb = 0;
    expect_push("VE_PRB count", 0, x, VE_PRB);
    x = d, x.prb0 = 60, x.nprb = 5;
    expect_push("VE_PRB range", 0, x, VE_PRB);
    x = d, x.layers = kLay + 1;
    expect_push("VE_LAYERS", 0, x, VE_LAYERS);
    x = d, x.mask = 0;
    expect_push("VE_LAYERS mask", 0, x, VE_LAYERS);
    x = d, x.mask = 1, x.layers = kAnt / 4 + 1;
    if (x.layers <= kLay) expect_push("VE_LAYERS group", 0, x, VE_LAYERS);
    x = d, x.kind = ZF;
    expect_push("VE_MODE", 0, x, VE_MODE);
    x = d, x.kind = ADMM, x.iter = 9;
    expect_push("VE_ITER", 0, x, VE_ITER);
    x = d, x.slot = 3;
    expect_push("VE_WINDOW", 0, x, VE_WINDOW);
    x = d, x.type = EST, x.slot = 0;
    expect_push("VE_WINDOW est", 0, x, VE_WINDOW);
    x = d, x.type = EST, x.slot = 1, x.prb0 = 0, x.nprb = 64;
    int groups = 64 / (2 << bundle_code);
    uint64_t limit_saved = dut->csr_host_cmem_limit;
    qsetp(dut->csr_host_cmem_limit, 0, kCmemAw + 1, 2 * groups * kRecWords - 1);
    expect_push("VE_CMEM", 0, x, VE_CMEM);
    dut->csr_host_cmem_limit = limit_saved;
    x = d, x.nprb = 40;
    set_rsv(0, job_cost(x, bundle_code, 4) - 1);
    expect_push("VE_ADMIT", 0, x, VE_ADMIT);
    x = d;
    dut->csr_ten_en = (1 << kTen) - 2;
    expect_push("VE_DISABLED", 0, x, VE_DISABLED);
    dut->csr_ten_en = (1 << kTen) - 1;
    x = d, x.type = EST, x.nprb = 4 * (2 << bundle_code);
    qsetp(dut->csr_host_fbud, 0, 8, 3);
    expect_push("VE_FBUDGET", 0, x, VE_FBUDGET);
    qsetp(dut->csr_host_fbud, 0, 8, 40);
  }

  // ADMISSION AT THE RESERVATION BOUNDARY
  {
    Desc d;
    d.type = UL, d.slot = 2, d.sym = 5, d.prb0 = 3, d.nprb = 23, d.tag = 10;
    long c1 = job_cost(d, bundle_code, 4);
    Desc e = d;
    e.prb0 = 30, e.nprb = 7, e.tag = 11, e.kind = ADMM, e.iter = 3;
    long c2 = job_cost(e, bundle_code, 4);
    Desc f = d;
    f.prb0 = 40, f.nprb = 9, f.tag = 12, f.kind = AUTO, f.iter = 2;
    long c3 = job_cost(f, bundle_code, 4);
    set_rsv(1, c1 + c2 + c3);
    expect_push("admit first", 1, d, VE_NONE, -1);
    expect_push("admit second", 1, e, VE_NONE, -1);
    Desc g = f;
    g.nprb = 10, g.tag = 13;
    if (job_cost(g, bundle_code, 4) > c3) expect_push("refuse past rsv", 1, g, VE_ADMIT);
    expect_push("admit exactly rsv", 1, f, VE_NONE, -1);
    Desc h = f;
    h.nprb = 1, h.kind = MMSE, h.tag = 14;
    expect_push("refuse when full", 1, h, VE_ADMIT);
    h.sym = 6, h.tag = 15;
    expect_push("other interval", 1, h, VE_NONE, -1);
    std::printf("costs %ld %ld %ld\n", c1, c2, c3);

    // A DL job of symbol 7 runs in interval 6, so it shares the charge of the UL job of symbol 6.
    long ul6 = job_cost(h, bundle_code, 4);
    Desc dl = h;
    dl.type = DL, dl.kind = ZF, dl.sym = 7, dl.tag = 16;
    long dl7 = job_cost(dl, bundle_code, 4);
    set_rsv(1, ul6 + dl7 - 1);
    qsetp(dut->csr_cfg_kinds, 4 * 1, 4, 0xF);
    expect_push("DL charged to the interval before its symbol", 1, dl, VE_ADMIT);
    qsetp(dut->csr_cfg_kinds, 4 * 1, 4, 0x7);
    set_rsv(1, c1 + c2 + c3);
  }

  // QUEUE AND COMPLETION-QUEUE LIMITS
  {
    set_rsv(2, 60000);
    Desc d;
    d.type = UL, d.slot = 2, d.sym = 12, d.nprb = 1;
    for (int i = 0; i < 16; ++i) {
      d.tag = 100 + i;
      expect_push("fill queue", 2, d, VE_NONE, -1);
    }
    d.tag = 99;
    expect_push("VE_QFULL", 2, d, VE_QFULL);
    // soft reset ends every queued job with RESET in order
    dut->csr_ten_rst = 1u << 2;
    dut->csr_ten_in_rst = 1u << 2;
    step();
    for (int i = 0; i < 4; ++i) step();
    dut->csr_ten_in_rst = 0;
    for (auto& e : ten[2].expect) e.second = ST_RESET;
    run(100);
    check(ten[2].expect.empty(), "reset entries delivered", ten[2].expect.size(), 0);
  }

  // EST AND UL FLOW ON TWO TENANTS, BACK TO BACK ISSUE
  {
    while (!(sym == 2)) run(1);
    for (int t = 0; t < kTen; t += 2) set_rsv(t, 60000);
    for (int t = 0; t < kTen; t += 2) {
      Desc est;
      est.type = EST, est.slot = slot + 1, est.prb0 = 0, est.nprb = kFlowPrb, est.layers = 4, est.tag = 40 + t;
      est.kind = MMSE;
      expect_push("est push", t, est, VE_NONE, ST_OK);
      for (int s = 0; s < 3; ++s) {
        Desc ul;
        ul.type = UL, ul.slot = slot + 1, ul.sym = s, ul.prb0 = 0, ul.nprb = kFlowPrb, ul.layers = 4;
        ul.tag = 50 + 10 * t + s, ul.mod = 3;
        expect_push("ul push", t, ul, VE_NONE, ST_OK);
      }
    }
    long ops_before = op_cycles;
    first_op = -1;
    for (int i = 0; i < 36; ++i) {
      run(kSymCycles / 2);
      if (getenv("TB_TRACE"))
        std::printf("trace slot %d sym %d status %08x %08x est %x rx %x avail %" PRIx64 " ops %ld\n", slot, sym,
                    (unsigned)dut->sch_csr_status[0], (unsigned)dut->sch_csr_status[1], dut->sch_gr_est_act,
                    dut->sch_io_rx_act, (uint64_t)dut->io_sch_avail, op_cycles);
    }
    long vectors = 2 * 3 * kFlowPrb * 12;
    check(op_cycles - ops_before == vectors, "ops issued", op_cycles - ops_before, vectors);
    for (int t = 0; t < kTen; t += 2) check(ten[t].expect.empty(), "flow completions", ten[t].expect.size(), 0);
    std::printf("flow: %ld ops\n", op_cycles - ops_before);
  }

  // BACK TO BACK: vectors already waiting for two tenants
  {
    for (int t = 0; t < kTen; t += 2) ten[t].feed = false;
    while (!(sym == 2)) run(1);
    int target = (slot + 1) & 255;
    for (int t = 0; t < kTen; t += 2) {
      Desc est;
      est.type = EST, est.slot = target, est.prb0 = 0, est.nprb = kFlowPrb, est.layers = 4, est.tag = 70 + t;
      expect_push("est push 2", t, est, VE_NONE, ST_OK);
      Desc ul;
      ul.type = UL, ul.slot = target, ul.sym = 1, ul.prb0 = 0, ul.nprb = kFlowPrb, ul.layers = 4, ul.tag = 80 + t;
      expect_push("ul push 2", t, ul, VE_NONE, ST_OK);
    }
    while (!(slot == target && sym == 2)) run(1);
    for (int t = 0; t < kTen; t += 2) {
      ten[t].avail += ten[t].rx_left;
      ten[t].rx_left = 0;
    }
    uint32_t done = 5;
    dut->io_sch_rx_done = done;
    dut->io_sch_rx_status = 0;
    dut->eval();
    long ops_before = op_cycles;
    first_op = -1;
    run(3000);
    long vectors = 2 * kFlowPrb * 12;
    long span = last_op - first_op + 1;
    check(op_cycles - ops_before == vectors, "back-to-back ops", op_cycles - ops_before, vectors);
    check(span == vectors, "one op per cycle, no gaps", span, vectors);
    std::printf("back to back: %ld ops in %ld cycles\n", op_cycles - ops_before, span);
    for (int t = 0; t < kTen; t += 2) {
      ten[t].feed = true;
      check(ten[t].expect.empty(), "b2b completions", ten[t].expect.size(), 0);
    }
  }

  // DEADLINE: the vectors of tenant 3 stop half way
  {
    ten[3].feed = false;
    set_rsv(3, 60000);
    while (!(sym == 2)) run(1);
    int target = (slot + 1) & 255;
    Desc est;
    est.type = EST, est.slot = target, est.prb0 = 0, est.nprb = 16, est.layers = 2, est.tag = 90;
    expect_push("est push 3", 3, est, VE_NONE, ST_OK);
    Desc ul;
    ul.type = UL, ul.slot = target, ul.sym = 0, ul.prb0 = 0, ul.nprb = 16, ul.layers = 2, ul.tag = 91;
    expect_push("ul late", 3, ul, VE_NONE, ST_DEADLINE);
    run(20 * kSymCycles);
    check(ten[3].expect.empty(), "deadline completions", ten[3].expect.size(), 0);
    ten[3].feed = true;
  }

  // Ready bank that a bind for slot s would find in the cmem model, newest first.
  auto ready_bank = [&](int t, int s) -> const Bank* {
    const Bank* pick = nullptr;
    for (int b = 0; b < 2; ++b) {
      const Bank& bk = ten[t].bank[b];
      if (bk.state == 2 && ((s - bk.tag) & 255) < 128 && (!pick || ((bk.tag - pick->tag) & 255) < 128)) pick = &bk;
    }
    return pick;
  };
  auto refs = [&](int t) { return ten[t].bank[0].refs + ten[t].bank[1].refs; };
  auto has_term = [&](int t, int status) {
    for (auto& x : ten[t].terms)
      if (x.second == status) return true;
    return false;
  };
  for (int t = 0; t < kTen; ++t) set_rsv(t, 60000);

  // NOT_READY AND VE_CQ_ROOM: tenant 1 has never built a bank
  {
    while (!(sym == 2)) run(1);
    ten[1].hold = true;
    ten[1].opened.clear();
    Desc d;
    d.type = UL, d.slot = slot, d.sym = sym + 1, d.nprb = 1, d.layers = 1;
    int want = bind_status(ready_bank(1, d.slot), d, bundle_code);
    check(want == ST_NOT_READY, "tenant 1 has no bank", want, ST_NOT_READY);
    for (int i = 0; i < 16; ++i) {
      d.tag = 120 + i;
      expect_push("not ready push", 1, d, VE_NONE, want);
    }
    run(300);
    int visible = qfield(dut->sch_csr_cq_count, 5 * 1, 5);
    check(visible == 16, "entries waiting for software", visible, 16);
    check((dut->sch_csr_status[1] & 31) == 0, "queue drained", dut->sch_csr_status[1] & 31, 0);
    d.tag = 140;
    expect_push("VE_CQ_ROOM", 1, d, VE_CQ_ROOM);
    ten[1].hold = false;
    run(100);
    check(ten[1].expect.empty(), "not ready completions", ten[1].expect.size(), 0);
    d.tag = 141;
    expect_push("room after pop", 1, d, VE_NONE, want);
    run(100);
    check(ten[1].opened.empty(), "no packet for a job that ends at the head", ten[1].opened.size(), 0);
    check(refs(1) == 0, "no bank reference", refs(1), 0);
  }

  // SOFT RESET IN THE PUSH_DONE CYCLE: refused, nothing charged or reserved, later jobs still complete
  {
    while (!(sym == 2)) run(1);
    Desc d;
    d.type = UL, d.slot = (slot + 1) & 255, d.sym = 0, d.nprb = 8, d.layers = 1, d.tag = 150;
    set_rsv(1, job_cost(d, bundle_code, 4));
    int reserved = qfield(dut->sch_csr_status[1], 5, 5);
    int got = push(1, d, true);
    check(got == VE_DISABLED, "reset in the push_done cycle", got, VE_DISABLED);
    for (int i = 0; i < 16; ++i) step();
    dut->csr_ten_in_rst = 0;
    check(last_ev == ((1 << 8) | VE_DISABLED), "EL_PUSH of the push refused at push_done", last_ev,
          (1 << 8) | VE_DISABLED);
    check((int)qfield(dut->sch_csr_status[1], 5, 5) == reserved, "no entry reserved for the refused push",
          qfield(dut->sch_csr_status[1], 5, 5), reserved);
    check((int)qfield(dut->sch_csr_status[1], 0, 5) == 0, "no descriptor queued for the refused push",
          qfield(dut->sch_csr_status[1], 0, 5), 0);
    // The refused push charged nothing, so the same job still fits the reservation.
    d.tag = 151;
    expect_push("push after the refused one", 1, d, VE_NONE, bind_status(ready_bank(1, d.slot), d, bundle_code));
    while (!(slot == d.slot && sym == 1)) run(1);
    run(100);
    check(ten[1].expect.empty(), "completion after the refused push", ten[1].expect.size(), 0);
    set_rsv(1, 60000);
  }

  // SOFT RESET IN THE LAST ACTIVATION CYCLE: a bind of tenant 1 is refused as the reset comes, and its entry
  // ends with RESET only. A second post would trip the completion checker.
  {
    while (!(sym == 2)) run(1);
    Desc d;
    d.type = UL, d.slot = slot, d.sym = sym + 1, d.nprb = 1, d.layers = 1, d.tag = 152;
    check(bind_status(ready_bank(1, d.slot), d, bundle_code) == ST_NOT_READY, "tenant 1 still has no bank", 0, 1);
    ten[1].hold = true;
    expect_push("job bound at reset", 1, d, VE_NONE, ST_RESET);
    int wait = 0;
    while (!(dut->sch_cm_bind_valid && dut->sch_cm_bind_tenant == 1) && wait++ < 100) step();
    check(wait < 100, "bind of tenant 1", wait, 0);
    // act_gnt is in the bind cycle, and the activation ends three cycles later
    for (int i = 0; i < 3; ++i) step();
    dut->csr_ten_rst = 1u << 1;
    dut->csr_ten_in_rst = 1u << 1;
    step();
    for (int i = 0; i < 16; ++i) step();
    dut->csr_ten_in_rst = 0;
    ten[1].hold = false;
    run(100);
    check(ten[1].expect.empty(), "RESET entry of the job bound at reset", ten[1].expect.size(), 0);
    d.slot = slot, d.sym = sym + 1, d.tag = 153;
    expect_push("push after the reset", 1, d, VE_NONE, bind_status(ready_bank(1, d.slot), d, bundle_code));
    run(300);
    check(ten[1].expect.empty(), "completion after the reset", ten[1].expect.size(), 0);
  }

  // SOFT RESET IN THE LAST ACTIVATION CYCLE OF A GRANTED BIND: the job ends with RESET, opens no packet and
  // keeps no bank
  {
    while (!(sym == 2)) run(1);
    int s1 = (slot + 1) & 255;
    Desc est;
    est.type = EST, est.slot = s1, est.nprb = 8, est.layers = 1, est.tag = 154;
    expect_push("est before the granted bind", 1, est, VE_NONE, ST_OK);
    run(400);
    check(ten[1].expect.empty(), "est before the granted bind ended", ten[1].expect.size(), 0);
    Desc d;
    d.type = UL, d.slot = s1, d.sym = 0, d.nprb = 8, d.layers = 1, d.tag = 155;
    int want = bind_status(ready_bank(1, s1), d, bundle_code);
    check(want == ST_OK, "bank ready for the granted bind", want, ST_OK);
    ten[1].hold = true;
    ten[1].opened.clear();
    expect_push("job granted at reset", 1, d, VE_NONE, ST_RESET);
    long wait = 0;
    while (!(dut->sch_cm_bind_valid && dut->sch_cm_bind_tenant == 1) && wait++ < 15L * kSymCycles) step();
    check(wait < 15L * kSymCycles, "granted bind of tenant 1", wait, 0);
    for (int i = 0; i < 3; ++i) step();
    dut->csr_ten_rst = 1u << 1;
    dut->csr_ten_in_rst = 1u << 1;
    step();
    for (int i = 0; i < 16; ++i) step();
    dut->csr_ten_in_rst = 0;
    ten[1].hold = false;
    run(100);
    check(ten[1].expect.empty(), "RESET entry of the job granted at reset", ten[1].expect.size(), 0);
    check(ten[1].opened.empty(), "no packet for the job granted at reset", ten[1].opened.size(), 0);
    check(refs(1) == 0, "no bank kept by the job granted at reset", refs(1), 0);
    check(qfield(dut->sch_csr_status[1], 12, 2) == 0, "no active UL job after the reset",
          qfield(dut->sch_csr_status[1], 12, 2), 0);
  }

  // PREFETCH FAULT, LENGTH, OVERFLOW AND MALFORMED ON ONE SLOT
  {
    while (!(sym == 2)) run(1);
    int target = (slot + 1) & 255;
    for (int t = 0; t < kTen; ++t) {
      ten[t].opened.clear();
      ten[t].terms.clear();
      ten[t].rels = 0;
    }
    Desc est;
    est.type = EST, est.slot = target, est.prb0 = 0, est.nprb = kFlowPrb, est.layers = 4, est.kind = MMSE;
    Bank built;  // the bank the EST job describes
    built.kind = est.kind, built.layers = est.layers, built.mask = est.mask, built.bundle = bundle_code;
    built.prb0 = est.prb0, built.nprb = est.nprb;
    Desc ul;
    ul.type = UL, ul.slot = target, ul.prb0 = 0, ul.nprb = kFlowPrb, ul.layers = 4, ul.mod = 1;
    for (int t = 0; t < kTen; ++t) {
      est.tag = 150 + t;
      expect_push("est push 4", t, est, VE_NONE, ST_OK);
    }
    // tenant 0: the first prefetch faults, the next job runs
    fault_ten = 0;
    Desc a = ul, b = ul;
    a.sym = 0, a.tag = 160, b.sym = 1, b.tag = 161;
    expect_push("fault job", 0, a, VE_NONE, ST_PARTITION);
    expect_push("after fault", 0, b, VE_NONE, ST_OK);
    // tenants 1 and 2: the ingress ends the receive early
    ten[1].cut_after = 30, ten[1].cut_status = ST_LENGTH;
    ten[2].cut_after = 50, ten[2].cut_status = ST_OVERFLOW;
    for (int t = 1; t <= 2; ++t) {
      a.tag = 162 + 2 * t, b.tag = 163 + 2 * t;
      expect_push("cut job", t, a, VE_NONE, ten[t].cut_status);
      expect_push("after cut", t, b, VE_NONE, ST_OK);
    }
    // tenant 3: jobs that do not suit the bank, then one that does
    Desc m[5];
    for (int i = 0; i < 5; ++i) m[i] = ul, m[i].sym = 0, m[i].tag = 170 + i;
    m[0].layers = 2;
    m[1].mask = 0x7;
    m[2].kind = ADMM, m[2].iter = 2;
    // the bundle is taken from the configuration at push
    for (int i = 0; i < 5; ++i) {
      int bundle = (i == 3) ? bundle_code + 1 : bundle_code;
      qsetp(dut->csr_cfg_bundle, 2 * 3, 2, bundle);
      expect_push("bind check", 3, m[i], VE_NONE, bind_status(&built, m[i], bundle));
    }
    qsetp(dut->csr_cfg_bundle, 2 * 3, 2, bundle_code);
    check(bind_status(&built, m[4], bundle_code) == ST_OK, "matching job", 1, 0);
    long ops0 = ten[0].ops;
    for (int i = 0; i < 36; ++i) run(kSymCycles / 2);
    for (int t = 0; t < kTen; ++t) {
      check(ten[t].expect.empty(), "directed completions", ten[t].expect.size(), 0);
      check(ten[t].avail == 0, "ring emptied by pops and skips", ten[t].avail, 0);
      check(refs(t) == 0, "bank references released", refs(t), 0);
    }
    check(has_term(0, ST_PARTITION), "term with PARTITION", 0, 1);
    check(has_term(1, ST_LENGTH), "term with LENGTH", 0, 1);
    check(has_term(2, ST_OVERFLOW), "term with OVERFLOW", 0, 1);
    check(ten[0].ops - ops0 <= 2L * 12 * kFlowPrb, "faulted batch not issued", ten[0].ops - ops0, 2L * 12 * kFlowPrb);
    check(ten[0].ops - ops0 >= 12L * kFlowPrb, "next job issued in full", ten[0].ops - ops0, 12L * kFlowPrb);
    check(ten[3].opened.size() == 1, "packets of tenant 3", ten[3].opened.size(), 1);
    check(ten[3].rels == 5, "releases of tenant 3", ten[3].rels, 5);
    check(ten[3].terms.empty(), "no term for MALFORMED", ten[3].terms.size(), 0);
  }

  // DEADLINE PASSED BEFORE THE HEAD: an UL job waits behind a DL job
  {
    while (!(sym == 2)) run(1);
    qsetp(dut->csr_cfg_kinds, 4 * 2, 4, 0xF);
    qsetp(dut->csr_cfg_ul_deadline, 16 * 2, 16, 100);
    ten[2].opened.clear();
    Desc dl;
    dl.type = DL, dl.slot = slot, dl.sym = sym + 2, dl.kind = ZF, dl.tag = 180;
    Desc ul;
    ul.type = UL, ul.slot = slot, ul.sym = sym + 1, ul.tag = 181;
    // The DL FIFO stays full, so the DL job waits at the head until its lead point in symbol
    // sym + 1, long after the UL deadline.
    check(kSymCycles - 200 > 100, "UL deadline before the DL lead point", 0, 1);
    dlq_force = 0;
    expect_push("dl at head", 2, dl, VE_NONE, ST_DEADLINE);
    expect_push("ul behind dl", 2, ul, VE_NONE, ST_DEADLINE);
    run(4 * kSymCycles);
    check(ten[2].expect.empty(), "head deadline completions", ten[2].expect.size(), 0);
    check(ten[2].opened.empty(), "no packet for a late head", ten[2].opened.size(), 0);
    dlq_force = -1;
    qsetp(dut->csr_cfg_kinds, 4 * 2, 4, 0x7);
    qsetp(dut->csr_cfg_ul_deadline, 16 * 2, 16, 2 * kSymCycles);
  }

  // SOFT RESET WITH AN ACTIVE UL JOB, AN ACTIVE EST JOB AND QUEUED JOBS
  {
    while (!(sym == 2)) run(1);
    int s1 = (slot + 1) & 255, s2 = (slot + 2) & 255;
    ten[0].terms.clear();
    ten[0].opened.clear();
    ten[0].cancels = 0;
    ten[0].est_block = s2;
    Desc est;
    est.type = EST, est.slot = s1, est.prb0 = 0, est.nprb = kFlowPrb, est.layers = 4, est.tag = 190;
    expect_push("est before reset", 0, est, VE_NONE, ST_OK);
    Desc est2 = est;
    est2.slot = s2, est2.tag = 193;
    expect_push("est active at reset", 0, est2, VE_NONE, ST_RESET);
    Desc ul;
    ul.type = UL, ul.slot = s1, ul.sym = 0, ul.prb0 = 0, ul.nprb = kFlowPrb, ul.layers = 4, ul.tag = 191;
    expect_push("active at reset", 0, ul, VE_NONE, ST_RESET);
    ul.sym = 1, ul.tag = 192;
    expect_push("queued at reset", 0, ul, VE_NONE, ST_RESET);
    ul.slot = s2, ul.sym = 0, ul.tag = 194;
    expect_push("queued behind est", 0, ul, VE_NONE, ST_RESET);
    ten[0].feed_budget = 100;
    while (!(slot == s1 && sym == 0)) run(1);
    run(1000);
    check((dut->sch_io_rx_act & 1) == 1, "UL job receiving at reset", dut->sch_io_rx_act & 1, 1);
    check((dut->sch_gr_est_act & 1) == 1, "EST job active at reset", dut->sch_gr_est_act & 1, 1);
    // The job of symbol 1 is activated behind the receiving one, so both hold the bank.
    check(refs(0) == 2, "bank bound at reset", refs(0), 2);
    size_t terms_before = ten[0].terms.size();
    long ops_at_reset = ten[0].ops;
    dut->csr_ten_rst = 1;
    dut->csr_ten_in_rst = 1;
    step();
    check(ten[0].ops == ops_at_reset, "ops stop in the reset cycle", ten[0].ops - ops_at_reset, 0);
    for (int i = 0; i < 20; ++i) step();
    dut->csr_ten_in_rst = 0;
    ten[0].feed_budget = -1;
    ten[0].est_block = -1;
    run(200);
    check(ten[0].expect.empty(), "one RESET entry per job", ten[0].expect.size(), 0);
    check(ten[0].terms.size() == terms_before, "no term for a reset tenant", ten[0].terms.size(), terms_before);
    check(refs(0) == 0, "bank released by reset", refs(0), 0);
    check(ten[0].cancels == 1, "EST bank cancelled", ten[0].cancels, 1);
    check(qfield(dut->sch_csr_status[0], 10, 4) == 0, "no active job after reset", dut->sch_csr_status[0], 0);
    // the tenant runs again
    while (!(sym == 2)) run(1);
    int s3 = (slot + 1) & 255;
    long ops_before = ten[0].ops;
    est.slot = s3, est.tag = 195;
    expect_push("est after reset", 0, est, VE_NONE, ST_OK);
    ul.slot = s3, ul.sym = 0, ul.tag = 196;
    expect_push("ul after reset", 0, ul, VE_NONE, ST_OK);
    while (!(slot == s3 && sym == 3)) run(1);
    run(kSymCycles);
    check(ten[0].expect.empty(), "completions after reset", ten[0].expect.size(), 0);
    check(ten[0].ops - ops_before == 12L * kFlowPrb, "ops after reset", ten[0].ops - ops_before, 12L * kFlowPrb);
  }

  // NEXT RECEIVE WITHOUT A GAP: two symbols of tenant 2 activated before the first vector
  {
    const int t = 2;
    const int nprb = 8;
    ten[t].feed = false;
    while (!(sym == 2)) run(1);
    int target = (slot + 1) & 255;
    Desc est;
    est.type = EST, est.slot = target, est.prb0 = 0, est.nprb = kFlowPrb, est.layers = 4, est.tag = 200;
    expect_push("est for two symbols", t, est, VE_NONE, ST_OK);
    Desc ul;
    ul.type = UL, ul.slot = target, ul.prb0 = 0, ul.nprb = nprb, ul.layers = 4, ul.mod = 2;
    ul.sym = 0, ul.tag = 201;
    expect_push("first symbol", t, ul, VE_NONE, ST_OK);
    ul.sym = 1, ul.tag = 202;
    expect_push("second symbol", t, ul, VE_NONE, ST_OK);
    bool both = false;
    // The jobs bind at the lead point of the slot before the target.
    for (int i = 0; i < 16 * kSymCycles && !both; ++i) {
      run(1);
      both = ((dut->sch_io_rx_act >> t) & 1) && ((dut->sch_io_rx_next_act >> t) & 1);
    }
    check(both, "second job shown as next while the first receives", both, 1);
    int first_jid = qfield(dut->sch_io_rx_jid, 4 * t, 4);
    int second_jid = qfield(dut->sch_io_rx_next_jid, 4 * t, 4);
    ten[t].given_log.clear();
    ten[t].eager = true;
    ten[t].feed = true;
    long ops_before = ten[t].ops;
    run(2 * kSymCycles);
    const int nvec = 12 * nprb;
    auto& log = ten[t].given_log;
    check(log.size() == 2u * nvec, "vectors delivered", log.size(), 2 * nvec);
    if (log.size() == 2u * nvec) {
      check(log[nvec - 1].second == first_jid, "last vector of the first job", log[nvec - 1].second, first_jid);
      check(log[nvec].second == second_jid, "first vector of the second job", log[nvec].second, second_jid);
      long span = log.back().first - log.front().first + 1;
      check(span == 2 * nvec, "one vector per cycle across the symbols", span, 2 * nvec);
    }
    check(ten[t].ops - ops_before == 2L * nvec, "ops of both symbols", ten[t].ops - ops_before, 2L * nvec);
    check(ten[t].expect.empty(), "completions of both symbols", ten[t].expect.size(), 0);
    check(ten[t].avail == 0, "ring emptied", ten[t].avail, 0);
    ten[t].eager = false;
    std::printf("next receive: %zu vectors, jobs %d and %d\n", log.size(), first_jid, second_jid);
  }

  // DEFICIT CLASSES: every vector of four tenants waits, and each choice is replayed against the
  // arbitration rules with the testbench's own deficits, turn credits and turn.
  {
    const int nprb = 30;
    const int turn = std::max(48, kPa + 8);
    std::vector<long> costs;  // batches of one job in PRB order, 4-PRB groups
    for (int prb = 0; prb < nprb; prb += 4) costs.push_back(std::max(12 * std::min(4, nprb - prb), kSpan));
    long job = 0;
    for (long c : costs) job += c;
    // all reserved, two reserved, all slack, and three reserved with room left for the short last batch
    const long rsv[4] = {2 * 48 + 4, job + 10, 0, 3 * 48 + std::max(24, kSpan) + 4};
    for (int t = 0; t < kTen; ++t) {
      ten[t].feed = false;
      set_rsv(t, 60000);
    }
    while (!(sym == 2)) run(1);
    int target = (slot + 1) & 255;
    for (int t = 0; t < kTen; ++t) {
      Desc est;
      est.type = EST, est.slot = target, est.prb0 = 0, est.nprb = 32, est.layers = 4, est.tag = 210 + t;
      expect_push("est for classes", t, est, VE_NONE, ST_OK);
      Desc ul;
      ul.type = UL, ul.slot = target, ul.sym = 0, ul.prb0 = 0, ul.nprb = nprb, ul.layers = 4, ul.mod = 3;
      ul.tag = 220 + t;
      expect_push("ul for classes", t, ul, VE_NONE, ST_OK);
    }
    const int all = (1 << kTen) - 1;
    for (int i = 0; i < 20 * kSymCycles && (dut->sch_io_rx_act & all) != all; ++i) run(1);
    check((dut->sch_io_rx_act & all) == all, "four jobs receiving", dut->sch_io_rx_act & all, all);
    run(2);
    pf_hold = true;
    for (int t = 0; t < kTen; ++t) {
      ten[t].avail += ten[t].rx_left;
      ten[t].rx_left = 0;
      set_rsv(t, rsv[t]);
    }
    dut->io_sch_rx_done = all;
    dut->io_sch_rx_status = 0;
    dut->eval();
    size_t strobes_before = stb_log.size();
    while (stb_log.size() == strobes_before) run(1);
    run(10);
    for (int t = 0; t < kTen; ++t)
      check((long)(dut->sch_csr_status[t] >> 16) == rsv[t], "deficit loaded at the strobe", dut->sch_csr_status[t] >> 16,
            rsv[t]);
    int ptr = pf_log.empty() ? kTen - 1 : pf_log.back().second;
    size_t first = pf_log.size();
    if (getenv("TB_TRACE"))
      for (int t = 0; t < kTen; ++t)
        std::printf("class start t%d avail %d status %08x rx %x\n", t, ten[t].avail, (unsigned)dut->sch_csr_status[t],
                    dut->sch_io_rx_act);
    long release = (long)cycle;
    pf_hold = false;
    run(costs.size() * kTen * 60 + 2 * kSymCycles);

    long deficit[4];
    size_t next[4] = {0, 0, 0, 0};
    long work_since[4];
    for (int t = 0; t < kTen; ++t) deficit[t] = rsv[t], work_since[t] = release;
    size_t si = 0;
    while (si < stb_log.size() && stb_log[si] < release) ++si;
    int reserved = 0, slack = 0;
    long worst = 0;
    long credit[4], quantum[4];
    for (int t = 0; t < kTen; ++t) quantum[t] = quantum_of((int)rsv[t]);
    std::vector<std::pair<long, std::vector<long>>> credit_after;  // (choice cycle, credits after it)
    size_t ti = 0;
    for (size_t i = first; i < pf_log.size(); ++i) {
      long c = pf_log[i].first;
      int got = pf_log[i].second;
      while (ti < turn_log.size() && turn_log[ti].cycle < c) ++ti;
      check(ti < turn_log.size() && turn_log[ti].cycle == c, "turn record of the choice", ti, turn_log.size());
      if (ti >= turn_log.size()) break;
      if (i == first) {
        std::copy(turn_log[ti].credit, turn_log[ti].credit + kTen, credit);
        credit_after.push_back({-1, std::vector<long>(credit, credit + kTen)});
      }
      for (int t = 0; t < kTen; ++t)
        check(turn_log[ti].credit[t] == credit[t], "class case credit against the model", turn_log[ti].credit[t],
              credit[t]);
      while (si < stb_log.size() && stb_log[si] < c) {
        for (int t = 0; t < kTen; ++t) {
          bool had = next[t] < costs.size() && deficit[t] >= costs[next[t]];
          deficit[t] = rsv[t];
          if (!had) work_since[t] = stb_log[si] + 1;
        }
        ++si;
      }
      int in_rsv = 0, in_slack = 0;
      for (int u = 0; u < kTen; ++u) {
        if (next[u] >= costs.size()) continue;
        in_slack |= 1 << u;
        if (deficit[u] >= costs[next[u]]) in_rsv |= 1 << u;
      }
      const bool cls = in_rsv != 0;
      bool round_end = false;
      int want = credit_choose(credit, quantum, cls ? in_rsv : in_slack, ptr, round_end);
      check(got == want, "choice against the arbitration rules", got, want);
      if (getenv("TB_TRACE") || got != want)
        std::printf("choice %zu cycle %ld got %d want %d ptr %d deficits %ld %ld %ld %ld next %zu %zu %zu %zu\n", i - first,
                    c - release, got, want, ptr, deficit[0], deficit[1], deficit[2], deficit[3], next[0], next[1],
                    next[2], next[3]);
      if (got != want) break;
      bool strobe_now = si < stb_log.size() && stb_log[si] == c;
      credit[got] -= costs[next[got]];
      if (cls) {
        // Wait bound of the specification, without ADMM load: 2 BATCH_HOLD, plus (D + 1) Q_u and
        // E (C_MAX - 1) for every other tenant, plus the strobes in the wait.
        long c0 = work_since[got];
        long k0 = credit_after.front().second[got];
        for (const auto& ca : credit_after)
          if (ca.first < c0) k0 = ca.second[got];
        long d = 0;
        while (k0 + d * quantum[got] <= 0) ++d;
        long e = (k0 > -quantum[got]) ? 1 : d + 1;
        const long hold = std::max(48, kSpan), cmax = hold + tile_term(48, 8);
        long bound = 2 * hold;
        for (int u = 0; u < kTen; ++u)
          if (u != got) bound += (d + 1) * quantum[u] + e * (cmax - 1);
        for (long sc : stb_log)
          if (sc >= c0 && sc < c) ++bound;
        check(c - c0 <= bound, "reserved wait within the bound", c - c0, bound);
        worst = std::max(worst, c - work_since[got]);
        if (!strobe_now) deficit[got] -= costs[next[got]];
        ++reserved;
      } else {
        ++slack;
      }
      ++next[got];
      ptr = got;
      credit_after.push_back({c, std::vector<long>(credit, credit + kTen)});
      for (int t = 0; t < kTen; ++t) {
        bool has = next[t] < costs.size() && deficit[t] >= costs[next[t]];
        if (t == got || !has) work_since[t] = c + 1;
      }
    }
    for (int t = 0; t < kTen; ++t) check(next[t] == costs.size(), "batches chosen", next[t], costs.size());
    check(reserved > 0 && slack > 0, "both classes used", reserved, slack);
    for (int t = 0; t < kTen; ++t) {
      check(ten[t].expect.empty(), "class completions", ten[t].expect.size(), 0);
      ten[t].feed = true;
      set_rsv(t, 60000);
    }
    std::printf("classes: %d reserved, %d slack, longest reserved wait %ld, batch turn %d\n", reserved, slack, worst,
                (kTen + 1) * turn);
  }

  // ADMISSION BY THE INTERVAL IN WHICH A JOB RUNS
  {
    while (!(sym == 2)) run(1);
    const int s1 = (slot + 1) & 255, s2 = (slot + 2) & 255;
    // An UL job of symbol 13 and a DL job of symbol 0 of the next slot run in one interval.
    qsetp(dut->csr_cfg_kinds, 4 * 3, 4, 0xF);
    Desc ul;
    ul.type = UL, ul.slot = s1, ul.sym = 13, ul.prb0 = 0, ul.nprb = 9, ul.tag = 20;
    Desc dl = ul;
    dl.type = DL, dl.kind = ZF, dl.slot = s2, dl.sym = 0, dl.nprb = 7, dl.tag = 21;
    long cu = job_cost(ul, bundle_code, 4), cd = job_cost(dl, bundle_code, 4);
    set_rsv(3, cu + cd - 1);
    expect_push("UL of symbol 13", 3, ul, VE_NONE, -1);
    expect_push("DL of the next slot shares the interval", 3, dl, VE_ADMIT);
    set_rsv(3, cu + cd);
    dl.tag = 22;
    expect_push("DL of the next slot within R_T", 3, dl, VE_NONE, -1);

    // A lead of a whole symbol moves the DL job two intervals back.
    qsetp(dut->csr_cfg_kinds, 4 * 0, 4, 0xF);
    qsetp(dut->csr_cfg_dl_lead, 16 * 0, 16, kSymCycles);
    ul.slot = s1, ul.sym = 9, ul.tag = 23;
    set_rsv(0, cu + cd - 1);
    expect_push("UL of symbol 9", 0, ul, VE_NONE, -1);
    dl.slot = s1, dl.sym = 11, dl.tag = 24;
    expect_push("DL of symbol 11 runs in interval 9", 0, dl, VE_ADMIT);
    dl.sym = 10, dl.tag = 25;
    expect_push("DL of symbol 10 runs in interval 8", 0, dl, VE_NONE, -1);
    qsetp(dut->csr_cfg_dl_lead, 16 * 0, 16, 200);
    dl.sym = 12, dl.tag = 26;
    expect_push("DL of symbol 12 with a short lead runs in interval 11", 0, dl, VE_NONE, -1);
    qsetp(dut->csr_cfg_kinds, 4 * 0, 4, 0x7);
    qsetp(dut->csr_cfg_kinds, 4 * 3, 4, 0x7);

    // 2-PRB bundles at K = 8: every 24-vector batch holds an iteration for max(24 / TILES, TILE_RT)
    // cycles.
    Desc adm;
    adm.type = UL, adm.slot = s1, adm.sym = 12, adm.prb0 = 2, adm.nprb = 8, adm.kind = ADMM, adm.iter = 8, adm.tag = 27;
    qsetp(dut->csr_cfg_bundle, 2 * 3, 2, 0);
    long ca = job_cost(adm, 0, 4);
    // four 24-vector batches, and a drain term of the two largest
    const long ca_rule = 4L * (std::max(24, kSpan) + 8 * std::max(24 / kTiles, kTileRt)) + 2 * 24;
    check(ca == ca_rule, "2-PRB ADMM cost from the rules", ca, ca_rule);
    set_rsv(3, ca - 1);
    expect_push("2-PRB ADMM K=8 above R_T", 3, adm, VE_ADMIT);
    set_rsv(3, ca);
    adm.tag = 28;
    expect_push("2-PRB ADMM K=8 at R_T", 3, adm, VE_NONE, -1);

    // A bank of 45 2-PRB groups at K = 8 against R_T = 4,000. Charged at K v / TILES the job would
    // cost 3,963 and be admitted, although its batches hold the array for about 4,000 cycles. With
    // the round trip in the tile term it costs 6,123, and 29 groups (3,963) are the most that fit.
    const uint64_t nprb3 = qfield(dut->csr_cfg_nprb, 9 * 3, 9);
    qsetp(dut->csr_cfg_nprb, 9 * 3, 9, 273);
    Desc wide = adm;
    wide.sym = 11, wide.prb0 = 0, wide.nprb = 90, wide.tag = 34;
    Desc fit = wide;
    fit.nprb = 58, fit.tag = 35;
    const long cw = job_cost(wide, 0, 4), cf = job_cost(fit, 0, 4);
    const long group_rule = std::max(24, kSpan) + 8L * std::max(24 / kTiles, kTileRt);
    check(cw == 45 * group_rule + 48, "45 2-PRB groups at K=8 from the rules", cw, 45 * group_rule + 48);
    check(cf == 29 * group_rule + 48, "29 2-PRB groups at K=8 from the rules", cf, 29 * group_rule + 48);
    if (kAnt == 64) check(cw == 6123 && cf == 3963, "2-PRB bank costs at the full size", cw + cf, 6123 + 3963);
    set_rsv(3, 4000);
    expect_push("45 2-PRB groups at K=8 above R_T 4,000", 3, wide, cw > 4000 ? VE_ADMIT : VE_NONE, -1);
    expect_push("29 2-PRB groups at K=8 within R_T 4,000", 3, fit, cf > 4000 ? VE_ADMIT : VE_NONE, -1);
    qsetp(dut->csr_cfg_nprb, 9 * 3, 9, nprb3);
    qsetp(dut->csr_cfg_bundle, 2 * 3, 2, bundle_code);

    // Two 100 MHz carriers: ADMM at K = 3 beside MMSE fits, a second ADMM carrier does not. At 8 x 4 a
    // tile op carries two vectors and the pair of 273-PRB carriers exceeds 11,400, so there both
    // carriers have 264 PRBs (8,016 with the drain term, and 3,168).
    qsetp(dut->csr_cfg_nprb, 9 * 0, 9, 273);
    qsetp(dut->csr_cfg_nprb, 9 * 1, 9, 273);
    Desc car;
    car.type = UL, car.slot = s2, car.sym = 2, car.prb0 = 0, car.nprb = kAnt == 64 ? 273 : 264;
    car.layers = 16 < kLay ? 16 : kLay;
    car.kind = ADMM, car.iter = 3, car.tag = 30;
    Desc mm = car;
    mm.kind = MMSE, mm.tag = 31;
    long cadmm = job_cost(car, bundle_code, 4), cmmse = job_cost(mm, bundle_code, 4);
    if (kAnt == 64) {
      check(cadmm == 5883, "ADMM carrier cost", cadmm, 5883);
      check(cmmse == 3303, "MMSE carrier cost", cmmse, 3303);
    }
    if (kAnt != 64) check(cadmm == 8016 && cmmse == 3168, "layout-size carrier costs", cadmm + cmmse, 8016 + 3168);
    set_rsv(0, kAnt == 64 ? 5883 : cadmm);
    set_rsv(1, kAnt == 64 ? 3400 : cmmse);
    expect_push("ADMM carrier", 0, car, VE_NONE, -1);
    expect_push("MMSE carrier beside it", 1, mm, VE_NONE, -1);
    car.sym = 3, car.tag = 32;
    set_rsv(0, cadmm);
    set_rsv(1, 11400 - cadmm);
    expect_push("first ADMM carrier of two", 0, car, VE_NONE, -1);
    car.tag = 33;
    expect_push("second ADMM carrier refused", 1, car, VE_ADMIT);
    run(4);
    int want_ev = (1 << 8) | (0 << 4) | 9;
    check(last_ev == want_ev, "VE_ADMIT in the error log of tenant 1", last_ev, want_ev);
    qsetp(dut->csr_cfg_nprb, 9 * 0, 9, 64);
    qsetp(dut->csr_cfg_nprb, 9 * 1, 9, 64);
    for (int t = 0; t < kTen; ++t) set_rsv(t, 60000);
    run(32 * kSymCycles);
    for (int t = 0; t < kTen; ++t) check(ten[t].expect.empty(), "interval admission completions", ten[t].expect.size(), 0);
    std::printf("interval admission: UL %ld DL %ld, ADMM 2-PRB K=8 %ld, carriers ADMM %ld MMSE %ld\n", cu, cd, ca,
                cadmm, cmmse);
  }

  // ADMM BATCHES: MMSE, ADMM and AUTO tenants side by side, and an MMSE job right behind an ADMM job.
  // The testbench plays mtr_admm and the ADMM side of mtr_apply, and checks every choice, start and op.
  {
    while (!(sym == 2)) run(1);
    const int s1 = (slot + 1) & 255, s2 = (slot + 2) & 255;
    const int kind[4] = {MMSE, ADMM, AUTO, ADMM};
    const int iters[4] = {1, 3, 2, 4};
    long vectors = 0, ops_before = op_cycles;
    for (int t = 0; t < kTen; ++t) {
      set_rsv(t, 60000);
      ten[t].iter = iters[t];
      ten[t].starts = ten[t].tile_ops = ten[t].admm_ops = 0;
      Desc est;
      est.type = EST, est.slot = s1, est.prb0 = 0, est.nprb = 16, est.layers = 4, est.kind = kind[t];
      est.tag = 10 + t;
      expect_push("admm est", t, est, VE_NONE, ST_OK);
      int syms = (t == 3) ? 1 : 2;
      for (int k = 0; k < syms; ++k) {
        Desc ul;
        ul.type = UL, ul.slot = s1, ul.sym = (t == 3) ? 13 : k, ul.prb0 = 0, ul.nprb = (t == 3) ? 8 : 16;
        ul.layers = 4, ul.kind = kind[t], ul.iter = iters[t], ul.mod = (t + k) & 3, ul.tag = 20 + 2 * t + k;
        expect_push("admm ul", t, ul, VE_NONE, ST_OK);
        vectors += 12L * ul.nprb;
      }
    }
    // tenant 3 goes on with an MMSE bank in the next slot
    Desc est3;
    est3.type = EST, est3.slot = s2, est3.prb0 = 0, est3.nprb = 16, est3.layers = 4, est3.kind = MMSE, est3.tag = 30;
    expect_push("mmse est after admm", 3, est3, VE_NONE, ST_OK);
    Desc ul3;
    ul3.type = UL, ul3.slot = s2, ul3.sym = 0, ul3.prb0 = 0, ul3.nprb = 8, ul3.layers = 4, ul3.mod = 1, ul3.tag = 31;
    expect_push("mmse job behind the admm job", 3, ul3, VE_NONE, ST_OK);
    vectors += 12L * ul3.nprb;
    ten[3].eager_slot = s2;  // the MMSE job's vectors wait in the ring while the ADMM batches drain
    tile_clash = 0;
    while (!(slot == s2 && sym == 3)) run(1);
    run(2 * kSymCycles);
    ten[3].eager_slot = -1;
    check(tile_clash == 0, "no full op in a tile-op cycle", tile_clash, 0);
    check(op_cycles - ops_before == vectors, "admm ops", op_cycles - ops_before, vectors);
    check(ten[0].starts == 0, "no start for the MMSE tenant", ten[0].starts, 0);
    check(ten[1].starts == 8, "one start per ADMM batch", ten[1].starts, 8);
    check(ten[1].admm_ops == 2 * 16 * 12, "matched-filter ops of the ADMM tenant", ten[1].admm_ops, 2 * 16 * 12);
    check(ten[2].starts == 4, "AUTO batches with an ADMM record", ten[2].starts, 4);
    check(ten[3].starts == 2, "starts of the ADMM job", ten[3].starts, 2);
    for (int t = 0; t < kTen; ++t) {
      check(ten[t].expect.empty(), "admm completions", ten[t].expect.size(), 0);
      check(ten[t].avail == 0, "admm rings empty", ten[t].avail, 0);
      check(!ten[t].resv[0] && !ten[t].resv[1], "no slot left reserved", ten[t].resv[0] + ten[t].resv[1], 0);
    }
    std::printf("admm: starts %ld %ld %ld, tile ops %ld %ld %ld\n", ten[1].starts, ten[2].starts, ten[3].starts,
                ten[1].tile_ops, ten[2].tile_ops, ten[3].tile_ops);
  }

  // ADMM BATCH CHARGE: one 48-vector ADMM batch at K = 8 alone in its interval. After the choice the
  // deficit must be R_T less max(v, SPAN) + K max(v / TILES, TILE_RT), its tile term.
  {
    const int t = 1, iter = 8;
    const long batch = std::max(48, kSpan) + tile_term(48, iter);
    const long rsv = batch + 300;
    while (!(sym == 2)) run(1);
    const int target = (slot + 1) & 255;
    set_rsv(t, 60000);
    ten[t].iter = iter;
    Desc est;
    est.type = EST, est.kind = ADMM, est.slot = target, est.prb0 = 0, est.nprb = 4, est.layers = 4, est.tag = 140;
    expect_push("EST job for the ADMM charge", t, est, VE_NONE, ST_OK);
    Desc ul = est;
    ul.type = UL, ul.sym = 1, ul.iter = iter, ul.mod = 1, ul.tag = 141;
    check(job_cost(ul, bundle_code, 4) == batch + 48, "one-batch ADMM job cost with its drain term",
          job_cost(ul, bundle_code, 4), batch + 48);
    expect_push("ADMM job for the charge", t, ul, VE_NONE, ST_OK);
    set_rsv(t, rsv);
    while (!(slot == target && sym == 1 && cyc_in_sym == kSymCycles - 2)) run(1);
    long deficit = dut->sch_csr_status[t] >> 16;
    check(deficit == rsv - batch, "deficit after a reserved ADMM batch at K = 8", deficit, rsv - batch);
    set_rsv(t, 60000);
    run(kSymCycles);
    check(ten[t].expect.empty(), "ADMM charge completions", ten[t].expect.size(), 0);
    check(ten[t].avail == 0, "ADMM charge ring empty", ten[t].avail, 0);
    ten[t].iter = 1;
    std::printf("ADMM charge: batch %ld, deficit %ld of %ld\n", batch, deficit, rsv);
  }

  // DL JOBS: binding by kind, packets, deadlines, the UL tail beside the DL head, and DL FIFO backpressure
  {
    for (int t = 0; t < kTen; ++t) {
      qsetp(dut->csr_cfg_kinds, 4 * t, 4, 0xF);
      set_rsv(t, 60000);
      ten[t].dterms.clear();
      ten[t].dl_ops = 0;
      ten[t].opened.clear();
    }
    while (!(sym == 2)) run(1);
    const int s1 = (slot + 1) & 255;
    // tenant 0 ZF, tenant 1 MMSE with a DL job, tenant 2 ZF with an UL job, tenant 3 ZF with no layer vectors
    const int bank_kind[4] = {ZF, MMSE, ZF, ZF};
    for (int t = 0; t < kTen; ++t) {
      Desc est;
      est.type = EST, est.slot = s1, est.prb0 = 0, est.nprb = 16, est.layers = 4, est.kind = bank_kind[t];
      est.tag = 40 + t;
      expect_push("dl est", t, est, VE_NONE, ST_OK);
    }
    Desc dl;
    dl.type = DL, dl.kind = ZF, dl.slot = s1, dl.prb0 = 0, dl.nprb = 16, dl.layers = 4;
    dl.sym = 1, dl.tag = 50;
    expect_push("dl job", 0, dl, VE_NONE, ST_OK);
    dl.sym = 2, dl.nprb = 6, dl.tag = 51;
    expect_push("second dl job", 0, dl, VE_NONE, ST_OK);
    dl.sym = 1, dl.nprb = 16, dl.tag = 52;
    expect_push("dl job on an MMSE bank", 1, dl, VE_NONE, ST_MALFORMED);
    Desc ul;
    ul.type = UL, ul.kind = ZF, ul.slot = s1, ul.sym = 1, ul.prb0 = 0, ul.nprb = 4, ul.layers = 4, ul.tag = 53;
    // an UL job of kind ZF is refused at push, so an MMSE UL job meets the ZF bank at its bind
    expect_push("UL kind ZF refused", 2, ul, VE_MODE);
    ul.kind = MMSE, ul.tag = 54;
    expect_push("UL job on a ZF bank", 2, ul, VE_NONE, ST_MALFORMED);
    ten[3].lfeed = false;
    dl.sym = 3, dl.tag = 55;
    expect_push("dl job without layer vectors", 3, dl, VE_NONE, ST_DEADLINE);
    long ops0 = ten[0].dl_ops;
    long deadline_cycle = -1;
    while (!(slot == s1 && sym == 4)) {
      run(1);
      if (deadline_cycle < 0 && !ten[3].dterms.empty()) deadline_cycle = cyc_in_sym + (sym == 2 ? 0 : kSymCycles);
    }
    run(kSymCycles);
    ten[3].lfeed = true;
    check(ten[0].dl_ops - ops0 == 12L * 22, "DL ops of tenant 0", ten[0].dl_ops - ops0, 12L * 22);
    check(ten[1].dl_ops == 0 && ten[2].dl_ops == 0, "no DL op for a malformed job", ten[1].dl_ops + ten[2].dl_ops, 0);
    check(ten[3].dterms.size() == 1 && ten[3].dterms[0].second == ST_DEADLINE, "DL deadline term", ten[3].dterms.size(), 1);
    // L(t) of symbol 3 lies csr_cfg_dl_lead (200) cycles before its strobe, in symbol 2
    check(deadline_cycle >= kSymCycles - 200 && deadline_cycle <= kSymCycles - 200 + 8, "DL deadline at L(t)",
          deadline_cycle, kSymCycles - 200);
    for (int t = 0; t < kTen; ++t) {
      check(ten[t].expect.empty(), "dl completions", ten[t].expect.size(), 0);
      check(ten[t].lavail == 0, "layer rings empty", ten[t].lavail, 0);
      check(refs(t) == 0, "DL bank references released", refs(t), 0);
    }
    check(dlq_max <= kDlqDepth + 2, "DL FIFO within its depth", dlq_max, kDlqDepth + 2);
    std::printf("dl: %ld ops, deadline term at %ld\n", ten[0].dl_ops - ops0, deadline_cycle);
  }

  // UL TAIL AND DL HEAD: the MMSE bank of slot n and the ZF bank of slot n+1 in use at once,
  // with the DL FIFO held full for a while, which holds back only the DL batches
  {
    while (!(sym == 2)) run(1);
    const int n = (slot + 1) & 255, n1 = (slot + 2) & 255;
    const int t = 0, u = 1;
    Desc est;
    est.type = EST, est.slot = n, est.prb0 = 0, est.nprb = 16, est.layers = 4, est.kind = MMSE, est.tag = 60;
    expect_push("UL bank of slot n", t, est, VE_NONE, ST_OK);
    est.slot = n1, est.kind = ZF, est.tag = 61;
    expect_push("ZF bank of slot n+1", t, est, VE_NONE, ST_OK);
    est.slot = n, est.kind = MMSE, est.tag = 62;
    expect_push("other tenant's bank", u, est, VE_NONE, ST_OK);
    Desc ul;
    ul.type = UL, ul.slot = n, ul.sym = 13, ul.prb0 = 0, ul.nprb = 16, ul.layers = 4, ul.mod = 2, ul.tag = 63;
    expect_push("UL tail", t, ul, VE_NONE, ST_OK);
    Desc dl;
    dl.type = DL, dl.kind = ZF, dl.slot = n1, dl.sym = 0, dl.prb0 = 0, dl.nprb = 16, dl.layers = 4, dl.tag = 64;
    expect_push("DL head", t, dl, VE_NONE, ST_OK);
    dl.sym = 1, dl.tag = 65;
    expect_push("second DL job", t, dl, VE_NONE, ST_OK);
    ul.sym = 12, ul.tag = 66;
    expect_push("other tenant's UL job", u, ul, VE_NONE, ST_OK);
    bool both = false;
    long ul_ops_stalled = 0, dl_ops_stalled = 0;
    while (!(slot == n && sym == 12 && cyc_in_sym >= kSymCycles - 400)) run(1);
    // From before the DL jobs bind until well into symbol 13 the FIFO shows room for packets but
    // not for a batch, while the UL tail of symbol 13 runs.
    dlq_drain = false;
    dlq_force = kTen + 1;
    long u0 = ten[t].ops, d0 = ten[t].dl_ops;
    while (!(sym == 13 && cyc_in_sym >= 1000)) {
      run(1);
      const Bank* b = ten[t].bank;
      if (b[0].refs > 0 && b[1].refs > 0 && b[0].kind != b[1].kind) both = true;
    }
    ul_ops_stalled = ten[t].ops - u0;
    dl_ops_stalled = ten[t].dl_ops - d0;
    check(ten[t].dopen_q.size() == 2, "DL packets open under backpressure", ten[t].dopen_q.size(), 2);
    dlq_force = -1;
    dlq_drain = true;
    while (!(slot == n1 && sym == 2)) {
      run(1);
      const Bank* b = ten[t].bank;
      if (b[0].refs > 0 && b[1].refs > 0 && b[0].kind != b[1].kind) both = true;
    }
    run(kSymCycles);
    check(both, "UL and ZF banks bound at once", both, 1);
    check(ul_ops_stalled > 0, "UL ops go on under DL backpressure", ul_ops_stalled, 1);
    check(dl_ops_stalled == 0, "no DL op while the FIFO is full", dl_ops_stalled, 0);
    check(ten[t].expect.empty() && ten[u].expect.empty(), "boundary completions", ten[t].expect.size(), 0);
    check(dlq_max <= kDlqDepth + 2, "DL FIFO within its depth", dlq_max, kDlqDepth + 2);
    std::printf("boundary: UL ops under DL backpressure %ld, DL FIFO peak %d\n", ul_ops_stalled, dlq_max);
    for (int k = 0; k < kTen; ++k) qsetp(dut->csr_cfg_kinds, 4 * k, 4, 0x7);
  }

  // RESERVED SHARE: four tenants keep vectors waiting through whole intervals, and their reservations
  // sum to the interval. At the full size tenant 0 runs 24-vector batches, which hold the array for
  // longer than their vectors. At every strobe of such an interval each tenant's deficit is at most
  // one batch cost or the carry-in of two batches (no ADMM load).
  auto reserved_share_case = [&]() {
    const int jobs = 8;
    const int nprb = (kAnt == 64) ? 32 : kFlowPrb;
    // Tenant 0 takes half of the interval at the full size, where its batches are short.
    const long rsv[4] = {kAnt == 64 ? 1500 : 750, kAnt == 64 ? 500 : 750, kAnt == 64 ? 500 : 750,
                         kAnt == 64 ? 500 : 750};
    const long carry = 2L * std::max(48, kSpan);
    long share_cost[4];
    for (int t = 0; t < kTen; ++t) {
      ten[t].eager = true;
      set_rsv(t, 60000);
    }
    while (!(sym == 2)) run(1);
    const int target = (slot + 1) & 255;
    for (int t = 0; t < kTen; ++t) {
      const int code = (t == 0 && kAnt == 64) ? 0 : bundle_code;
      qsetp(dut->csr_cfg_bundle, 2 * t, 2, code);
      share_cost[t] = std::max(12 * std::min(4, 2 << code), kSpan);
      Desc est;
      est.type = EST, est.slot = target, est.prb0 = 0, est.nprb = nprb, est.layers = 4, est.tag = 180 + t;
      expect_push("est for the share case", t, est, VE_NONE, ST_OK);
      for (int k = 0; k < jobs; ++k) {
        Desc ul;
        ul.type = UL, ul.slot = target, ul.sym = k, ul.prb0 = 0, ul.nprb = nprb, ul.layers = 4, ul.mod = 1;
        ul.tag = 184 + 8 * t + k;
        expect_push("ul for the share case", t, ul, VE_NONE, ST_OK);
      }
    }
    for (int t = 0; t < kTen; ++t) set_rsv(t, rsv[t]);
    while (!(slot == target)) run(1);

    // Each interval counts only while every tenant keeps two batches waiting in its ring.
    int checked = 0;
    for (int interval = 0; interval < 4; ++interval) {
      bool ready = true;
      int lowest[4] = {4096, 4096, 4096, 4096};
      while (cyc_in_sym != kSymCycles - 1) {
        for (int t = 0; t < kTen; ++t) {
          if (cyc_in_sym > 50) lowest[t] = std::min(lowest[t], ten[t].avail);
          if (cyc_in_sym > 50 && ten[t].avail < 2 * 48) ready = false;
        }
        run(1);
      }
      std::printf("reserved share interval %d: lowest rings %d %d %d %d\n", interval, lowest[0], lowest[1], lowest[2],
                  lowest[3]);
      if (!ready) break;
      for (int t = 0; t < kTen; ++t) {
        long deficit = dut->sch_csr_status[t] >> 16;
        check(deficit < share_cost[t] || deficit <= carry, "reserved share at the strobe", deficit,
              std::max(share_cost[t] - 1, carry));
      }
      ++checked;
      run(2);
    }
    check(checked >= 1, "intervals with every tenant ready throughout", checked, 1);

    for (int t = 0; t < kTen; ++t) set_rsv(t, 60000);
    for (int i = 0; i < 20 * kSymCycles; ++i) {
      bool left = false;
      for (int t = 0; t < kTen; ++t) left = left || !ten[t].expect.empty();
      if (!left) break;
      run(1);
    }
    for (int t = 0; t < kTen; ++t) {
      check(ten[t].expect.empty(), "share case completions", ten[t].expect.size(), 0);
      ten[t].eager = false;
      qsetp(dut->csr_cfg_bundle, 2 * t, 2, bundle_code);
    }
    std::printf("reserved share: %d intervals with every tenant ready\n", checked);
  };
  reserved_share_case();

  // RANDOM LOAD ON FOUR TENANTS: mixed bundles, batch sizes, reservations and arrival rates. The bound
  // checker asserts the classes, the deficit and the wait bound in every cycle.
  for (int round = 0; round < 3; ++round) {
    while (!(sym == 2)) run(1);
    const int target = (slot + 1) & 255;
    long vectors = 0;
    long ops_before = op_cycles;
    std::vector<int> bundles(kTen);
    for (int t = 0; t < kTen; ++t) {
      set_rsv(t, 60000);
      bundles[t] = (kAnt == 64) ? rng() % 3 : 1 + rng() % 2;
      qsetp(dut->csr_cfg_bundle, 2 * t, 2, bundles[t]);
      Desc est;
      est.type = EST, est.slot = target, est.prb0 = 0, est.nprb = 32, est.layers = 1 + rng() % kLay;
      est.tag = 230 + t;
      expect_push("random est", t, est, VE_NONE, ST_OK);
      long cost = 0;
      for (int k = 0; k < 3; ++k) {
        Desc ul;
        ul.type = UL, ul.slot = target, ul.sym = k, ul.layers = est.layers, ul.mod = rng() % 4;
        ul.prb0 = rng() % 12, ul.nprb = 4 + rng() % (29 - ul.prb0), ul.tag = 240 + 4 * t + k;
        expect_push("random ul", t, ul, VE_NONE, ST_OK);
        cost = std::max(cost, job_cost(ul, bundles[t], 4));
        vectors += 12L * ul.nprb;
      }
      ten[t].feed_pct = 30 + rng() % 71;
      set_rsv(t, rng() % (cost + cost / 4 + 1));
    }
    while (!(slot == target && sym == 3)) run(1);
    run(6 * kSymCycles);
    for (int t = 0; t < kTen; ++t) {
      check(ten[t].expect.empty(), "random load completions", ten[t].expect.size(), 0);
      check(ten[t].avail == 0, "random load rings empty", ten[t].avail, 0);
      ten[t].feed_pct = 100;
      qsetp(dut->csr_cfg_bundle, 2 * t, 2, bundle_code);
    }
    check(op_cycles - ops_before == vectors, "random load ops", op_cycles - ops_before, vectors);
    std::printf("random load %d: %ld vectors\n", round, vectors);
  }

  // DL RECEIVE ERRORS: the layer ingress ends a DL receive with LENGTH on tenant 0 and OVERFLOW on
  // tenant 1 before a batch is complete. Each job gets a term and an entry with that status, its
  // vectors are skipped, no op of it issues, and the next DL job of the tenant runs in full.
  auto dl_receive_errors = [&]() {
    while (!(sym == 2)) run(1);
    const int s1 = (slot + 1) & 255;
    const int cut[2] = {30, 40};
    const int status[2] = {ST_LENGTH, ST_OVERFLOW};
    long ops0[2];
    for (int t = 0; t < 2; ++t) {
      qsetp(dut->csr_cfg_kinds, 4 * t, 4, 0xF);
      set_rsv(t, 60000);
      ten[t].dterms.clear();
      ten[t].lcut_after = cut[t];
      ten[t].lcut_status = status[t];
      ops0[t] = ten[t].dl_ops;
      Desc est;
      est.type = EST, est.kind = ZF, est.slot = s1, est.prb0 = 0, est.nprb = 16, est.layers = 4, est.tag = 90 + t;
      expect_push("DL error bank", t, est, VE_NONE, ST_OK);
      Desc dl;
      dl.type = DL, dl.kind = ZF, dl.slot = s1, dl.prb0 = 0, dl.nprb = 16, dl.layers = 4;
      dl.sym = 1, dl.tag = 92 + 2 * t;
      expect_push("DL job cut short", t, dl, VE_NONE, status[t]);
      dl.sym = 2, dl.tag = 93 + 2 * t;
      expect_push("DL job after the cut", t, dl, VE_NONE, ST_OK);
    }
    while (!(slot == s1 && sym == 4)) run(1);
    run(kSymCycles);
    for (int t = 0; t < 2; ++t) {
      check(ten[t].expect.empty(), "DL error completions", ten[t].expect.size(), 0);
      check(ten[t].dterms.size() == 1, "DL error terms", ten[t].dterms.size(), 1);
      if (!ten[t].dterms.empty()) check(ten[t].dterms[0].second == status[t], "DL term status", ten[t].dterms[0].second, status[t]);
      check(ten[t].dl_ops - ops0[t] == 12L * 16, "DL ops: none of the cut job, all of the next", ten[t].dl_ops - ops0[t], 12L * 16);
      check(ten[t].lavail == 0, "layer ring emptied by skips", ten[t].lavail, 0);
      check(ten[t].lcut_after < 0, "DL receive cut", ten[t].lcut_after, -1);
      check(refs(t) == 0, "DL error bank references released", refs(t), 0);
      qsetp(dut->csr_cfg_kinds, 4 * t, 4, 0x7);
    }
  };
  dl_receive_errors();

  // ADMM BUDGET AT THE PUSH: an AUTO EST job of tenant 1 is pushed at budget 2, and CFG_ADMM_BUDGET
  // is raised to 9 before the job starts. The job must show the push value on sch_gr_est_budget for
  // every cycle it is active, because its bank was sized for two side slots.
  auto budget_at_push_case = [&]() {
    const int t = 1, pushed = 2, raised = 9;
    while (!(sym == 2)) run(1);
    const int target = (slot + 1) & 255;
    set_rsv(t, 60000);
    qsetp(dut->csr_cfg_admm_budget, 8 * t, 8, pushed);
    Desc est;
    est.type = EST, est.kind = AUTO, est.iter = 2, est.slot = target, est.prb0 = 0, est.nprb = 16, est.layers = 4;
    est.tag = 120;
    expect_push("AUTO EST job at budget 2", t, est, VE_NONE, ST_OK);
    qsetp(dut->csr_cfg_admm_budget, 8 * t, 8, raised);
    check(!((dut->sch_gr_est_act >> t) & 1), "EST job not yet active at the budget change",
          (dut->sch_gr_est_act >> t) & 1, 0);
    long active = 0;
    int wrong = -1;
    for (int i = 0; i < 4 * kSymCycles && (active == 0 || ((dut->sch_gr_est_act >> t) & 1)); ++i) {
      if ((dut->sch_gr_est_act >> t) & 1) {
        int got = (int)qfield(dut->sch_gr_est_budget, 8 * t, 8);
        if (got != pushed && wrong < 0) wrong = got;
        ++active;
      }
      run(1);
    }
    check(active > 0, "AUTO EST job started", active, 1);
    check(wrong < 0, "sch_gr_est_budget while active", wrong, pushed);
    run(100);
    check(ten[t].expect.empty(), "AUTO EST job completion", ten[t].expect.size(), 0);
    qsetp(dut->csr_cfg_admm_budget, 8 * t, 8, 4);
  };
  budget_at_push_case();

  // DEADLINE AND LEAD AT THE PUSH: the slot strobe that starts slot s1 commits a shorter UL deadline
  // for tenant 0 and a longer DL lead for tenant 3. Tenant 0 has an UL job bound before the strobe,
  // one pushed in the strobe cycle and one pushed after it, tenant 3 a DL job waiting at the head
  // for DL FIFO room, and tenant 1 an UL job under its own deadline. No job gets a vector, so each
  // one ends with DEADLINE, and its completion time shows which value it was checked against.
  auto deadline_at_push_case = [&]() {
    const int a = 0, b = 1, c = 3;
    const int old_deadline = 900, new_deadline = 300, other_deadline = 600;
    const int old_lead = 200, new_lead = 1500;
    for (int t = 0; t < kTen; ++t) {
      set_rsv(t, 60000);
      ten[t].done_log.clear();
    }
    qsetp(dut->csr_cfg_kinds, 4 * c, 4, 0xF);
    qsetp(dut->csr_cfg_ul_deadline, 16 * a, 16, old_deadline);
    qsetp(dut->csr_cfg_ul_deadline, 16 * b, 16, other_deadline);
    qsetp(dut->csr_cfg_dl_lead, 16 * c, 16, old_lead);
    ten[a].feed = false;
    ten[b].feed = false;
    // A slot of its own, so no bank of an earlier case carries the tag of slot s1
    const int before = slot;
    while (!(slot != before && sym == 2)) run(1);
    const int s0 = slot, s1 = (slot + 1) & 255;
    for (int t : {a, b, c}) {
      Desc est;
      est.type = EST, est.slot = s1, est.prb0 = 0, est.nprb = 8, est.layers = 2, est.kind = (t == c) ? ZF : MMSE;
      est.tag = 200 + t;
      expect_push("EST job before the commit", t, est, VE_NONE, ST_OK);
    }
    Desc ul;
    ul.type = UL, ul.slot = s1, ul.prb0 = 0, ul.nprb = 8, ul.layers = 2;
    ul.sym = 1, ul.tag = 210;
    expect_push("UL job before the commit", a, ul, VE_NONE, ST_DEADLINE);
    ul.tag = 211;
    expect_push("UL job of the other tenant", b, ul, VE_NONE, ST_DEADLINE);
    Desc dl;
    dl.type = DL, dl.kind = ZF, dl.slot = s1, dl.sym = 3, dl.prb0 = 0, dl.nprb = 8, dl.layers = 2, dl.tag = 212;
    dlq_force = 0;
    expect_push("DL job before the commit", c, dl, VE_NONE, ST_DEADLINE);

    // The next step is the strobe cycle. The push in it still samples the old deadline, and the
    // commit takes effect at the end of that cycle.
    while (!(slot == s0 && sym == 13 && cyc_in_sym == kSymCycles - 1)) run(1);
    const long strobe0 = (long)cycle;
    push_hook = [&]() {
      qsetp(dut->csr_cfg_ul_deadline, 16 * a, 16, new_deadline);
      qsetp(dut->csr_cfg_dl_lead, 16 * c, 16, new_lead);
    };
    ul.sym = 2, ul.tag = 213;
    expect_push("UL job pushed in the strobe cycle", a, ul, VE_NONE, ST_DEADLINE);
    check(slot == s1 && sym == 0, "push in the strobe cycle", slot, s1);
    ul.sym = 3, ul.tag = 214;
    expect_push("UL job after the commit", a, ul, VE_NONE, ST_DEADLINE);
    while (!(slot == s1 && sym == 5)) run(1);

    auto done_at = [&](int t, int tag) -> long {
      for (auto& x : ten[t].done_log)
        if (x.first == tag) return x.second;
      return -1;
    };
    auto strobe = [&](int k) { return strobe0 + (long)k * kSymCycles; };
    const int slack = 25;  // deadline flag, term, close report and completion queue
    struct Want {
      int t, tag;
      long at;
      const char* what;
    };
    const Want wants[] = {
        {a, 210, strobe(1) + old_deadline, "UL job bound before the commit keeps its deadline"},
        {a, 213, strobe(2) + old_deadline, "UL job pushed in the strobe cycle keeps the old deadline"},
        {a, 214, strobe(3) + new_deadline, "UL job pushed after the commit takes the new deadline"},
        {b, 211, strobe(1) + other_deadline, "other tenant keeps its own deadline"},
        {c, 212, strobe(3) - old_lead, "DL job queued before the commit keeps its lead"},
    };
    for (const Want& w : wants) {
      long got = done_at(w.t, w.tag);
      check(got >= w.at && got <= w.at + slack, w.what, got - strobe0, w.at - strobe0);
    }
    for (int t : {a, b, c}) check(ten[t].expect.empty(), "deadline case completions", ten[t].expect.size(), 0);
    dlq_force = -1;
    ten[a].feed = true;
    ten[b].feed = true;
    qsetp(dut->csr_cfg_kinds, 4 * c, 4, 0x7);
    for (int t : {a, b}) qsetp(dut->csr_cfg_ul_deadline, 16 * t, 16, 2 * kSymCycles);
    qsetp(dut->csr_cfg_dl_lead, 16 * c, 16, 200);
    std::printf("deadline at push: completions at +%ld +%ld +%ld, other tenant +%ld, DL +%ld\n",
                done_at(a, 210) - strobe0, done_at(a, 213) - strobe0, done_at(a, 214) - strobe0,
                done_at(b, 211) - strobe0, done_at(c, 212) - strobe0);
  };
  deadline_at_push_case();

  // AUTO BUDGET CHAIN: V (AUTO UL, b* 5) waits at the head of tenant 2 for egress room, with E
  // (AUTO EST, own budget 30) behind it. U (AUTO UL, own budget 5) is pushed two cycles before V
  // leaves the queue, and E claims as early as the hold on its request allows. Only jobs behind E
  // bound its budget, so U's b* takes E's 30 and E builds with 30. The bound checker holds U's b*
  // against the budget E's bank was built with.
  auto auto_chain_case = [&]() {
    const int t = 2, low = 5, high = 30;
    set_rsv(t, 60000);
    const int before = slot;
    while (!(slot != before && sym == 2)) run(1);
    const int s0 = slot, s = (slot + 1) & 255, s2 = (slot + 2) & 255;
    qsetp(dut->csr_cfg_admm_budget, 8 * t, 8, low);
    Desc est;
    est.type = EST, est.kind = AUTO, est.iter = 2, est.slot = s, est.prb0 = 0, est.nprb = 16, est.layers = 4;
    est.tag = 140;
    expect_push("AUTO EST job of bank A", t, est, VE_NONE, ST_OK);
    run(300);
    check(!((dut->sch_gr_est_act >> t) & 1), "bank A built", (dut->sch_gr_est_act >> t) & 1, 0);
    egr_room_set[t] = 0;
    Desc v = est;
    v.type = UL, v.sym = 0, v.mod = 1, v.tag = 141;
    expect_push("AUTO UL job V", t, v, VE_NONE, -1);
    qsetp(dut->csr_cfg_admm_budget, 8 * t, 8, high);
    Desc e = est;
    e.slot = s2, e.tag = 142;
    expect_push("AUTO EST job E", t, e, VE_NONE, ST_OK);
    qsetp(dut->csr_cfg_admm_budget, 8 * t, 8, low);

    // V can bind from its lead on, so it waits for room only.
    while (!(slot == s0 && sym == 13 && cyc_in_sym == kSymCycles - 100)) run(1);
    long bind_at = -1, claim_at = -1, room_at = -1, open_at = -1;
    int shown = -1, claim_bank = -1, u_bank = -1;
    before_edge = [&]() {
      if ((long)cycle == room_at) egr_room_set[t] = 2000;
      if (dut->sch_cm_bind_valid && dut->sch_cm_bind_tenant == t && bind_at < 0) bind_at = (long)cycle;
      if (((dut->sch_io_open >> t) & 1) && open_at < 0) open_at = (long)cycle;
      if (dut->sch_cm_claim_valid && dut->sch_cm_claim_tenant == t && claim_at < 0) {
        claim_at = (long)cycle;
        claim_bank = dut->cm_sch_claim_ok ? dut->cm_sch_claim_bank : -1;
      }
      if (dut->sch_cm_bind_valid && dut->sch_cm_bind_tenant == t && bind_at >= 0 && (long)cycle > bind_at &&
          u_bank < 0)
        u_bank = dut->cm_sch_bind_ok ? dut->cm_sch_bind_bank : -2;
      if (((dut->sch_gr_est_act >> t) & 1) && shown < 0) shown = (int)qfield(dut->sch_gr_est_budget, 8 * t, 8);
    };
    // A job is shown to mtr_io from the cycle after it leaves the queue, so the open pulse of V
    // must come three cycles after U's push.
    const long push_at = (long)cycle + 4;
    room_at = push_at - 3;
    run(4);
    Desc u = v;
    u.slot = s2, u.tag = 143;
    expect_push("AUTO UL job U", t, u, VE_NONE, -1);
    for (int i = 0; i < 2 * kSymCycles && shown < 0; ++i) run(1);
    check(open_at >= 0 && open_at - 1 == push_at + 2, "V leaves the queue two cycles after U's push",
          open_at - 1 - push_at, 2);
    check(claim_at > push_at + 7, "E claims after U's admission", claim_at - push_at, 8);
    check(shown == high, "effective budget of E", shown, high);
    std::printf("auto chain: U pushed at %ld, V granted at %+ld and left at %+ld, E claimed at %+ld with budget %d\n",
                push_at, bind_at - push_at, open_at - 1 - push_at, claim_at - push_at, shown);
    for (int i = 0; i < 20 * kSymCycles && !ten[t].expect.empty(); ++i) run(1);
    check(ten[t].expect.empty(), "auto chain completions", ten[t].expect.size(), 0);
    check(claim_bank >= 0 && u_bank == claim_bank, "U binds the bank E built", u_bank, claim_bank);
    before_edge = nullptr;
    qsetp(dut->csr_cfg_admm_budget, 8 * t, 8, 4);
  };
  auto_chain_case();

  for (int t = 0; t < kTen; ++t) check(ten[t].expect.empty(), "all completions", ten[t].expect.size(), 0);
  std::printf("%ld batches started a job\n", job_starts);
  check(job_starts > 0, "batches that start a job", job_starts, 1);
  std::printf("%ld UL and %ld DL prefetches, direction checked\n", ul_prefetches, dl_prefetches);
  check(ul_prefetches > 0 && dl_prefetches > 0, "prefetches of both directions", dl_prefetches, 1);
  if (errors == 0) {
    std::printf("PASS mtr_sched ant %d lay %d (%" PRIu64 " cycles)\n", kAnt, kLay, cycle);
    return 0;
  }
  std::printf("FAIL mtr_sched %" PRIu64 " errors\n", errors);
  return 1;
}

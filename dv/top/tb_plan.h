#pragma once

#include <cstdint>
#include <string>
#include <vector>

#include "tb_multi.h"
#include "tb_probe.h"

namespace tb {

// One DL job of a multi-tenant test.
struct DlStream {
  int tenant = 0;
  int jid = 0;
  DlJob job;
  std::string name;
};

// Jobs started at symbol strobes: the vectors of a job follow the strobe of
// (slot, symbol) by offset cycles at rate vectors per cycle.
class Cues {
 public:
  struct Cue {
    int slot = 0;
    int symbol = 0;
    uint64_t offset = 16;
    double rate = 0.4;
    size_t count = ~size_t(0);
    const Stream* ul = nullptr;
    const DlStream* dl = nullptr;
  };
  void ul(const Stream& s, int slot, int symbol, uint64_t offset, double rate, size_t count = ~size_t(0));
  void dl(const DlStream& s, int slot, int symbol, uint64_t offset, double rate, size_t count = ~size_t(0));
  void arm(Multi& m);  // sets env.on_strobe
  std::vector<Cue> list;
};

// The model's admission state of tenant t at the block's current slot and symbol.
void sync_time(Multi& m, mtr::AdmitState& st);

// Push of a data job that must be admitted exactly when the model admits it. A job that the block
// admits is tracked and expected to end OK with the model's LLRs. Returns whether the block
// admitted it.
bool push_against_model(Multi& m, mtr::AdmitState& st, Stream& s, const std::string& what);

// EST job through the model's admission, so that its AUTO budget and bank count for the tenant's
// later AUTO jobs, then built and ended.
void run_est(Multi& m, mtr::AdmitState& st, int t, EstJob& est);

// Steps until every expected packet is in, checking packets on the way.
bool run_to_end(Multi& m, uint64_t max_cycles);
// Expected packet and entry of an UL stream, then its push.
void expect_and_push(Multi& m, Stream& s);
// The same for a DL stream; its job id is the tenant's admission count.
void expect_and_push(Multi& m, DlStream& s);
DlStream make_dl(Multi& m, int t, const EstJob& est, int slot, int symbol, int prb0, int nprb, int layers,
                 mtr::Rng& rng);
// Symbol before (slot, symbol), 14 symbols per slot.
std::pair<int, int> previous_symbol(int slot, int symbol);
// Tenant counters that must stay zero: drops and aborts other than the listed statuses.
void check_clean(Multi& m, int t, const std::vector<int>& allowed_status = {});
// Every vector of the stream's packet and the model's x inside the ADMM box.
void check_box(Multi& m, const Stream& s, const EstJob& est, const LlrPacket& p);
// HOST PAGE
// Host-page registers of the bench's tenants, the tenants of mask enabled.
std::vector<mtr::HostTenant> host_tenants(const Bench& b, unsigned mask);
// Cycles from a ready, reserved batch of tenant t to its first op, from the model's bound with
// the quanta of the tenants of mask.
uint32_t first_op_allowance(const Bench& b, unsigned mask, int t);
// Raises the RSV of every tenant of mask to the least that passes the share check against
// the others, until no RSV changes. The sum may end above SYM_CYCLES, which host_check refuses.
void fit_shares(const mtr::Sizes& sz, std::vector<int>& rsv, const std::vector<int>& rates, unsigned mask);

// Ring partitions of a mix from the host page's ring check: the quanta of the counted tenants,
// the smallest AING_SIZE and LING_SIZE each one is accepted with, and the sizes given.
struct MixRings {
  std::vector<int> quanta;
  std::vector<int> need;
  std::vector<int> entries;
  int total() const;
};
// Tenant least gets its smallest ring. The others get at least their smallest ring and at
// least own[t] vectors (a job of theirs whose batches cost more than a cycle a vector), and
// share the rest of the 2,048 entries by rate. least < 0 gives every tenant the rest by rate.
MixRings mix_rings(const mtr::Sizes& sz, const std::vector<int>& rsv, const std::vector<int>& rates, unsigned mask,
                   int least, const std::vector<int>& own = {});

// EGR_SIZE of UL tenant t by the egress rule of the interface specification (streams, egress
// rule): the backlog that its share of llr_m by RATE leaves, for beats_per_vector beats a vector
// and a largest symbol of vectors, plus the fixed beats, rounded up to an even size.
int egress_rule(const mtr::Sizes& sz, const std::vector<int>& rsv, const std::vector<int>& rates, unsigned mask,
                size_t t, double beats_per_vector, int vectors);

// The 100 + 40 + 40 + 20 MHz mix with ADMM load beside the fast tenant: tenant 1 is the 100 MHz
// MMSE carrier, tenants 0 and 3 run ADMM and tenant 2 AUTO, all three at K = 8. The layout build
// runs smaller carriers at half the rates, because the ring check of four tenants at
// 100 + 40 + 40 + 20 asks for more than the 2,048 entries there.
struct AdmmMix {
  int sym = 11400;
  int fast = 1;
  int rate[4] = {40, 100, 40, 20};
  int kind[4] = {mtr::KIND_ADMM, mtr::KIND_MMSE, mtr::KIND_AUTO, mtr::KIND_ADMM};
  int prbs[4] = {};       // carrier of each tenant
  int job_prbs[4] = {};   // PRBs of every UL job
  int rsv_a = 0;          // tenant 0 reservation, room for bundle changes
  int cmem[5] = {};
  int egress[4] = {768, 2048, 768, 512};
  int budget = 0;         // ADMM budget of the AUTO tenant, most of its groups
  int iter = 8;
};
AdmmMix admm_mix();

// Ring peaks of the tenants of mask against the model's ring_peak_bound, with the tenant's own
// load where own gives one, one line each, a MEASURE line unless quiet. A tenant in checked fails
// above its bound, and every tenant of mask fails without any occupancy seen. Returns the smallest
// margin of a checked tenant to its bound.
int report_ring_peaks(Env& env, const mtr::Sizes& sz, const MixRings& rings, const std::vector<int>& rates,
                      unsigned mask, unsigned checked, int ring, const std::vector<mtr::OwnLoad>& own = {},
                      bool quiet = false);

// Ring partitions of the bench's tenants of mask as configured: quanta from RSV, the host page's
// smallest sizes and the sizes given.
MixRings rings_of(const Bench& b, unsigned mask);

// Ring peaks of the tenants of mask against the model's bound with drain turns (drain_ring_peak),
// every counted tenant of rings running jobs like jobs[t] under its configuration, and checked
// those of checked.
int check_drain_ring_peaks(Env& env, const Bench& b, const MixRings& rings, unsigned mask, unsigned checked,
                           const std::vector<mtr::Desc>& jobs, int ring = 0, bool quiet = false);

// Feeds the model's mtr_dlout with a DL job's precoded vectors.
void account_dl(Multi& m, mtr::DlOut& model, const DlStream& s, size_t vectors);

// ARBITER BENCH
// Host-page view of the bench's tenants, those of enabled counted as enabled, those of live as live
// and those of egr_busy with beats left in their egress partitions.
std::vector<mtr::HostTenant> host_view(const Bench& b, unsigned enabled, unsigned live, unsigned egr_busy = 0);
// The model's name of a per-tenant host register given by its tenant 0 address (kHostCmemBase to kHostRate).
mtr::HostReg host_reg_of(uint32_t reg);
// Quanta of the tenants of counted, zero for the others.
std::vector<int> quanta_of(const Bench& b, unsigned counted);
// Both rings of every tenant of mask at the smallest size the ring check takes among the tenants
// of mask, or at least floor, laid out one after the other.
void size_rings(Multi& m, unsigned mask, const int floor[kTen]);
// Reset, host pages with rings from size_rings, an enable that the model's host check must accept,
// and one commit for every tenant of mask.
void bring_up_checked(Multi& m, unsigned mask, int sym, const std::function<void(int, mtr::TenantCfg&)>& tweak,
                      const int floor[kTen]);
// Choice, array and drain logs from now on, and off again.
void start_logs(Env& env);
void stop_logs();

// BACKLOG FEEDER
// Keeps the antenna ring of each fed tenant near a target level, so that the
// tenant offers a batch in every cycle without overflowing its ring. Vectors of
// a job are sent only while the job is bound, that is once the job two places
// ahead of it in the tenant's queue has its packet.
class Feeder {
 public:
  explicit Feeder(Multi& m) : m_(m) {}

  // The job's vectors go out no earlier than cycle not_before.
  void add(Stream* s, uint64_t not_before = 0) {
    jobs_[s->tenant].push_back(s);
    not_before_[s->tenant].push_back(not_before);
  }
  // Vectors of t go out from cycle from on, once its first job is bound.
  void set_target(int t, int level, uint64_t from = 0) {
    target_[t] = level;
    from_[t] = from;
  }
  // At most rate vectors of t per cycle on average from now on, zero for no limit.
  void set_rate(int t, double rate) {
    rate_[t] = rate;
    tokens_[t] = 0.0;
  }

  void step();

  // Cycle of the last vector handed to the driver, 0 while vectors are left.
  uint64_t done_at(int t) const { return done_at_[t]; }
  bool feeding(int t) const { return next_job_[t] < jobs_[t].size(); }

 private:
  Multi& m_;
  std::vector<Stream*> jobs_[kTen];
  std::vector<uint64_t> not_before_[kTen];
  size_t next_job_[kTen] = {0, 0, 0, 0};
  size_t next_vec_[kTen] = {0, 0, 0, 0};
  uint64_t sent_[kTen] = {0, 0, 0, 0};
  uint64_t done_at_[kTen] = {0, 0, 0, 0};
  int target_[kTen] = {0, 0, 0, 0};
  uint64_t from_[kTen] = {0, 0, 0, 0};
  double rate_[kTen] = {0.0, 0.0, 0.0, 0.0};
  double tokens_[kTen] = {0.0, 0.0, 0.0, 0.0};
};

// DRAIN TURNS
// Drain turns of tenant t in the choice log.
std::vector<uint64_t> drain_turns(int t, const std::vector<Choice>& choices);

// Drain wait of every finished ADMM batch of tenant t against the model's drain_wait_bound, with one
// line, a MEASURE line unless quiet. Fails on a wait above the bound, and when t drained no batch.
struct DrainWaits {
  int batches = 0;
  int64_t longest = -1;
  uint64_t bound = 0;   // bound of the batch with the longest wait
  int64_t margin = 0;   // smallest margin to the bound
};
DrainWaits check_drain_waits(Env& env, const std::string& what, const std::vector<AdmmBatch>& batches, int t,
                             const std::vector<int>& quanta, bool quiet = false);

}  // namespace tb

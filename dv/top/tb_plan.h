#pragma once

#include <cstdint>
#include <string>
#include <vector>

#include "tb_multi.h"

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
// load where own gives one, one MEASURE line each. A tenant in checked fails above its bound, and every tenant of mask fails without any
// occupancy seen.
void report_ring_peaks(Env& env, const mtr::Sizes& sz, const MixRings& rings, const std::vector<int>& rates,
                       unsigned mask, unsigned checked, int ring, const std::vector<mtr::OwnLoad>& own = {});

// Feeds the model's mtr_dlout with a DL job's precoded vectors.
void account_dl(Multi& m, mtr::DlOut& model, const DlStream& s, size_t vectors);

}  // namespace tb

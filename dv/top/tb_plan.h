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
// Ring partitions of a mix of tenants from the ingress backlog rules: turn quanta, the
// BACKLOG_CYCLES window that covers every tenant's wait, the tile ops of one ADMM tenant
// (admm < 0 for none) and the backlog they add to the others, the host page's entries and
// each tenant's occupancy bound.
struct MixRings {
  std::vector<int> quanta;
  int backlog = 0;
  std::vector<int> entries;
  std::vector<double> bound;
};
MixRings mix_rings(const mtr::Sizes& sz, const std::vector<int>& rates, int admm, int tile_per_batch,
                   int admm_batches);

// The 100 + 40 + 40 + 20 MHz mix with ADMM load beside the fast tenant: tenant 1 is the 100 MHz
// MMSE carrier, tenants 0 and 3 run ADMM and tenant 2 AUTO, all three at K = 8. Jobs of the slower
// tenants fit their rings, so only the fast tenant's ring is at the host page's smallest size.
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
// Rings of that mix: BACKLOG_CYCLES covers the tile ops of the wait bound, the fast tenant gets
// the smallest ring the host page takes for it, and the others share the rest of the 2,048
// entries by rate. The bounds carry no growth term, because the round condition must hold.
MixRings admm_rings(const mtr::Sizes& sz, const std::vector<int>& rates, int fast);

// Feeds the model's mtr_dlout with a DL job's precoded vectors.
void account_dl(Multi& m, mtr::DlOut& model, const DlStream& s, size_t vectors);

}  // namespace tb

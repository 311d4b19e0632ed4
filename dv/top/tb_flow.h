#pragma once

#include <functional>
#include <string>
#include <vector>

#include "tb_bench.h"

namespace tb {

// One UL job of a round: descriptor fields chosen by the test.
struct UlSpec {
  int prb0 = 0;
  int nprb = 1;
  int mod = mtr::MOD_QPSK;
  int symbol = 0;
};

// Sequenced bring-up, EST and UL rounds of one MMSE tenant.
class Flow {
 public:
  explicit Flow(Env& e, int tenant = -1) : env(e), b(e), t(tenant < 0 ? e.default_tenant : tenant) {}

  Env& env;
  Bench b;
  int t;
  int next_tag = 1;
  int admitted = 0;        // jobs admitted since reset, gives the job id
  int completed_ok = 0;    // completion entries expected with status OK
  int sym_cycles = 11400;  // SYM_CYCLES register and symbol length while jobs run
  double noise_std = 60.0;

  void bring_up(int nprb, int bundle, const std::function<void(mtr::TenantCfg&)>& tweak = {},
                bool with_reset = true);
  void recommit();  // new tenant configuration from the next slot strobe
  int est_target() const;

  EstJob est(int layers, unsigned mask, int prb0, int nprb, double scale,
             const std::function<void(EstJob&)>& modify = {});
  EstJob est_push(int layers, unsigned mask, int prb0, int nprb, double scale,
                  const std::function<void(EstJob&)>& modify = {});
  bool est_finish(EstJob& job, int status = mtr::ST_OK);

  std::vector<UlJob> make_round(const EstJob& est, const std::vector<UlSpec>& specs);
  void push_round(std::vector<UlJob>& jobs);
  void bind_instant(const EstJob& est);
  bool wait_receiving(uint64_t max_cycles);
  void send_round(std::vector<UlJob>& jobs, const std::function<void(size_t)>& between = {});
  bool finish_round(uint64_t max_cycles = 400000);
  void ul_round(const EstJob& est, const std::vector<UlSpec>& specs);

  uint32_t status() { return env.read(tenant_reg(t, kStatus)); }
  bool wait_cq(unsigned count, uint64_t max_cycles);
  uint32_t counter(uint32_t reg) { return env.read(tenant_reg(t, reg)); }
};

double layer_scale(int layers);

}  // namespace tb

#pragma once

#include <functional>
#include <map>
#include <string>
#include <vector>

#include "tb_bench.h"

namespace tb {

// One UL job of a multi-tenant test, with the accept cycle of every vector.
struct Stream {
  int tenant = 0;
  UlJob job;
  std::string name;
  std::vector<uint64_t> accepted;
  int order = -1;  // position among the tenant's expected packets
};

// Several tenants on one block, each with its own partitions, tags and data.
class Multi {
 public:
  explicit Multi(Env& e);

  Env& env;
  Bench b;
  unsigned tenants = 0;  // enabled tenants
  int expected_packets[kTen] = {0, 0, 0, 0};
  int next_tag[kTen] = {1, 1, 1, 1};
  double noise_std = 300.0;

  // Partitions split evenly among the tenants of mask, in tenant order.
  void configure(unsigned mask, int sym_cycles, const std::function<void(int, mtr::TenantCfg&)>& tweak);
  // Reset, host pages, TEN_EN and one commit for every tenant of mask.
  void bring_up(unsigned mask, int sym_cycles, const std::function<void(int, mtr::TenantCfg&)>& tweak);

  // The bank of an EST job is predicted from the claim rule, so ADMM headers carry the right side slot.
  EstJob make_est(int t, int slot, int layers, unsigned mask, int prb0, int nprb, mtr::Rng& rng,
                  int kind = mtr::KIND_MMSE, const std::function<void(EstJob&)>& modify = {});
  Stream make_ul(int t, const EstJob& est, int slot, int symbol, int prb0, int nprb, int mod, mtr::Rng& rng,
                 int iter = 1);
  // Push of an EST job, its expected entry, and its rows once the job is active.
  // A refusal fails the test when must is set.
  bool start_est(int t, const EstJob& job, bool must);
  // Every expected entry of the tenants of jobs, checked in order.
  void finish_est(const std::vector<std::pair<int, EstJob*>>& jobs, uint64_t max_cycles);
  // The tenant's active EST job has ended; its entry stays for a later check.
  bool await_est(int t, uint64_t max_cycles);
  mtr::BankTable banks[kTen];

  // Timed antenna vectors of a job: the first count vectors, vector k no
  // earlier than start + k / rate. Returns the cycle of the last one.
  uint64_t schedule(const Stream& s, uint64_t start, double rate, size_t count);
  uint64_t schedule(const Stream& s, uint64_t start, double rate) { return schedule(s, start, rate, s.job.y.size()); }
  // Timed antenna vectors at the given cycles, one per vector from the first.
  void schedule_at(const Stream& s, const std::vector<uint64_t>& cycles);

  // Scoreboard of one tenant's job: packet and completion from the model.
  void expect(Stream& s);
  // Accept cycles land in the job of the same tenant, slot and symbol. With several_per_symbol, a
  // tenant's jobs of one symbol take its vectors in the order they were tracked, each up to its size.
  void track(Stream* s);
  bool several_per_symbol = false;
  // Pops a tenant's completion queue without checking it.
  int pop_all(int t);
  // Packet received for the stream, in order per tenant; nullptr when none yet.
  const LlrPacket* packet_of(int t, size_t index) const;

  // Largest margin of a job against the model's latency bound; prints misses.
  int check_latency(const Stream& s, const LlrPacket& p, const mtr::LatencyAllowance& allow, const std::string& tag);

 private:
  static int key(int t, int slot, int sym) { return (t << 12) | ((slot & 0xFF) << 4) | (sym & 0xF); }
  std::map<int, std::vector<Stream*>> tracked_;
};

}  // namespace tb

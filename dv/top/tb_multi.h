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
};

// Several tenants on one block, each with its own partitions, tags and data.
class Multi {
 public:
  explicit Multi(Env& e);

  Env& env;
  Bench b;
  unsigned tenants = 0;  // enabled tenants
  int next_tag[kTen] = {1, 1, 1, 1};
  double noise_std = 300.0;

  // Partitions split evenly among the tenants of mask, in tenant order.
  void configure(unsigned mask, int sym_cycles, const std::function<void(int, mtr::TenantCfg&)>& tweak);
  // Reset, host pages, TEN_EN and one commit for every tenant of mask.
  void bring_up(unsigned mask, int sym_cycles, const std::function<void(int, mtr::TenantCfg&)>& tweak);

  EstJob make_est(int t, int slot, int layers, unsigned mask, int prb0, int nprb, mtr::Rng& rng);
  Stream make_ul(int t, const EstJob& est, int slot, int symbol, int prb0, int nprb, int mod, mtr::Rng& rng);

  // Timed antenna vectors of a job: the first count vectors, vector k no
  // earlier than start + k / rate. Returns the cycle of the last one.
  uint64_t schedule(const Stream& s, uint64_t start, double rate, size_t count);
  uint64_t schedule(const Stream& s, uint64_t start, double rate) { return schedule(s, start, rate, s.job.y.size()); }

  // Scoreboard of one tenant's job: packet and completion from the model.
  void expect(Stream& s);
  // Accept cycles land in the job of the same tenant, slot and symbol.
  void track(Stream* s) { tracked_[key(s->tenant, s->job.desc.slot, s->job.desc.sym)] = s; }
  // Pops a tenant's completion queue without checking it.
  int pop_all(int t);
  // Packet received for the stream, in order per tenant; nullptr when none yet.
  const LlrPacket* packet_of(int t, size_t index) const;

  // Largest margin of a job against the model's latency bound; prints misses.
  int check_latency(const Stream& s, const LlrPacket& p, const mtr::LatencyAllowance& allow, const std::string& tag);

 private:
  static int key(int t, int slot, int sym) { return (t << 12) | ((slot & 0xFF) << 4) | (sym & 0xF); }
  std::map<int, Stream*> tracked_;
};

}  // namespace tb

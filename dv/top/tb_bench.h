#pragma once

#include <deque>
#include <string>
#include <vector>

#include "mtr_model.h"
#include "tb_env.h"

namespace tb {

// One expected llr_m packet.
struct ExpectedPacket {
  std::string name;
  std::vector<mtr::Beat> beats;
  int layers = 16;
  int bits = 2;  // LLRs per layer per vector
  std::vector<mtr::CVec> x;  // equalized symbols per vector, for mismatch reports
};

// Stimulus and expected results of one UL job.
struct UlJob {
  mtr::Desc desc;
  std::vector<mtr::CVec> y;
  std::vector<std::vector<mtr::CInt>> s;  // transmitted points per vector, for reporting
  mtr::UlResult expected;
};

// Stimulus and expected bank of one EST job.
struct EstJob {
  mtr::Desc desc;
  std::vector<mtr::CMat> h;  // ANT x LAY per group, 16-bit
  std::vector<mtr::DMat> h_double;
  mtr::Bank bank;
};

class Bench {
 public:
  explicit Bench(Env& env);

  Env& env;
  mtr::Sizes sz;
  mtr::HostCfg host;
  mtr::TenantCfg cfg[kTen];
  mtr::Rng data_rng;

  // BRING-UP
  void reset(int cycles = 8);
  void start_strobes(int sym_cycles);
  void setup_host(int tenant);    // host page settings of one tenant, tenant disabled
  void enable(unsigned mask);     // TEN_EN
  void write_config(int tenant);  // tenant page shadow registers and COMMIT
  void commit_and_wait(int tenant);
  void default_tenant(int tenant, int nprb, int bundle);

  // DESCRIPTORS
  ApbResult push(int tenant, const mtr::Desc& d);
  bool push_ok(int tenant, const mtr::Desc& d);  // fails the test when refused

  // STIMULUS
  EstJob make_est(int tenant, const mtr::Desc& d, double scale, mtr::Rng* rng = nullptr);
  void send_est(int tenant, const EstJob& job);
  UlJob make_ul(int tenant, const mtr::Desc& d, const EstJob& est, double noise_std, mtr::Rng* rng = nullptr);
  void send_ul(int tenant, const UlJob& job);
  mtr::CMat identical_users(const mtr::CMat& h, int a, int b);

  // SCOREBOARD
  void expect_packet(int tenant, const std::string& name, const mtr::UlResult& r, int layers, int mod);
  void expect_completion(int tenant, uint32_t entry, const std::string& name);
  void check_packets();
  bool packets_pending() const;
  bool drain(uint64_t max_cycles);             // every expected packet received
  void check_completions(int tenant, uint64_t max_cycles);  // CQ holds every expected entry
  std::vector<uint32_t> read_error_log(int tenant);
  std::vector<uint32_t> read_host_error_log();

  std::deque<ExpectedPacket> expected[kTen];
  std::deque<std::pair<uint32_t, std::string>> completions[kTen];
  uint64_t packets_checked = 0;
  uint64_t llrs_checked = 0;
  std::vector<LlrPacket> received_log[kTen];  // every received packet, in order
  bool scored[kTen] = {true, true, true, true};  // packets of an unscored tenant are only logged

 private:
  void compare(int tenant, const ExpectedPacket& e, const LlrPacket& p);
};

std::string hex32(uint32_t v);
mtr::Sizes build_sizes();

}  // namespace tb

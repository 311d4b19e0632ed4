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

// Stimulus and expected results of one DL job.
struct DlJob {
  mtr::Desc desc;
  std::vector<mtr::CVec> s;  // layer vectors in Q3.12, LAY entries each
  mtr::DlResult expected;
};

// One expected dl_ant_m packet.
struct ExpectedDl {
  std::string name;
  std::vector<mtr::DlBeat> beats;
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
  // The model sizes its arrays from the build, so a job with more layers than
  // the build or the mask holds ends the run before the model is called.
  void check_fits(const mtr::Desc& d);
  EstJob make_est(int tenant, const mtr::Desc& d, double scale, mtr::Rng* rng = nullptr);
  void send_est(int tenant, const EstJob& job);
  UlJob make_ul(int tenant, const mtr::Desc& d, const EstJob& est, double noise_std, mtr::Rng* rng = nullptr);
  void send_ul(int tenant, const UlJob& job);
  mtr::CMat identical_users(const mtr::CMat& h, int a, int b);
  DlJob make_dl(int tenant, const mtr::Desc& d, const EstJob& est, mtr::Rng* rng = nullptr);
  void send_dl(int tenant, const DlJob& job);
  // Timed layer vectors of a DL job, the first count of them, vector k no earlier than start + k / rate.
  uint64_t schedule_dl(int tenant, const DlJob& job, uint64_t start, double rate, size_t count);
  uint64_t schedule_dl(int tenant, const DlJob& job, uint64_t start, double rate) {
    return schedule_dl(tenant, job, start, rate, job.s.size());
  }

  // SCOREBOARD
  void expect_packet(int tenant, const std::string& name, const mtr::UlResult& r, int layers, int mod);
  void expect_completion(int tenant, uint32_t entry, const std::string& name);
  void expect_dl(int tenant, const std::string& name, const std::vector<mtr::DlBeat>& beats);
  void check_dl();
  // DL_POWER_a, DL_CLIP_a and DL_REPORT of a tenant against the model's mtr_dlout state.
  void check_dl_registers(int tenant, mtr::DlOut& model, const std::string& what);
  void check_packets();
  bool packets_pending() const;
  bool drain(uint64_t max_cycles);             // every expected packet received
  void check_completions(int tenant, uint64_t max_cycles);  // CQ holds every expected entry
  std::vector<uint32_t> read_error_log(int tenant);
  std::vector<uint32_t> read_host_error_log();

  std::deque<ExpectedPacket> expected[kTen];
  std::deque<std::pair<uint32_t, std::string>> completions[kTen];
  std::deque<ExpectedDl> expected_dl[kTen];
  std::vector<DlRxPacket> dl_log[kTen];  // every received DL packet, in order
  uint64_t dl_packets_checked = 0;
  int admitted[kTen] = {0, 0, 0, 0};  // pushes accepted since the bench was made, job id = admitted % 16
  uint64_t packets_checked = 0;
  uint64_t llrs_checked = 0;
  std::vector<LlrPacket> received_log[kTen];  // every received packet, in order
  bool scored[kTen] = {true, true, true, true};  // packets of an unscored tenant are only logged

 private:
  void compare(int tenant, const ExpectedPacket& e, const LlrPacket& p);
  void compare_dl(int tenant, const ExpectedDl& e, const DlRxPacket& p);
};

std::string hex32(uint32_t v);
// Q3.12 layer symbol of a constellation point.
mtr::CInt q312(mtr::CDouble p);
mtr::Sizes build_sizes();

}  // namespace tb

// Groups from the model's gram and ldl through mtr_filt, records checked bit-exact against the model.

#include <cinttypes>
#include <cmath>
#include <complex>
#include <cstdio>
#include <cstdlib>
#include <deque>
#include <map>
#include <memory>
#include <string>
#include <vector>

#include "Vmtr_filt.h"
#include "verilated.h"
#include "../../model/mtr_model.h"

namespace {

constexpr int kAnt = PARAM_ANT;
constexpr int kLay = PARAM_LAY;
constexpr int kTen = 4;
constexpr int kRecWords = 3 * kAnt / 8 + 1;
constexpr int kCmemW = 64 * kLay;
constexpr int kCmemDepth = 8 * kAnt * kLay;
constexpr int kCmemSubs = kCmemDepth >= 8192 ? 32 : 8;  // sub-banks, coefficient memory section
constexpr int kSideWords = (3 * kLay + 7) / 8;
constexpr int kGroupBudget = 300;
constexpr uint64_t kWatchdog = 200000;

mtr::Sizes sizes() { return mtr::Sizes{kAnt, kLay, kTen}; }

// BIT ACCESS ON VERILATOR WIDE SIGNALS
template <typename W>
void set_bits(W& wide, int lsb, int width, uint64_t value) {
  for (int b = 0; b < width; ++b) {
    const int pos = lsb + b;
    const uint32_t bit = 1u << (pos % 32);
    if ((value >> b) & 1) {
      wide[pos / 32] |= bit;
    } else {
      wide[pos / 32] &= ~bit;
    }
  }
}

template <typename W>
mtr::Bits get_bits(const W& wide, int width) {
  mtr::Bits out(width);
  for (int b = 0; b < width; ++b) {
    if ((wide[b / 32] >> (b % 32)) & 1) out.set(b, 1, 1);
  }
  return out;
}

template <typename W>
void set_from(W& wide, const mtr::Bits& bits) {
  for (int b = 0; b < bits.width; ++b) set_bits(wide, b, 1, bits.get(b, 1));
}

// GROUPS AND JOBS
struct Group {
  std::string name;
  int tenant = 0;
  int jid = 0;
  int index = 0;
  bool last = false;
  int layers = kLay;
  unsigned mask = 0xF;
  int base = 0;
  bool fault = false;  // every write of the group is reported as a partition fault
  bool twin_check = false;  // SINR of the floored twin layer checked against double
  bool dropped = false;  // its tenant is reset right after its last beat, nothing may be written
  size_t wait_done = 0;  // a dropped group is fed once this many jobs are done
  int kind = mtr::KIND_MMSE;
  uint32_t zf_power = 0;
  int ngroups = 1;
  int side_addr = 0;  // ADMM side slot
  uint32_t auto_thr = 0;
  int auto_budget = 0;
  bool auto_admm = false;
  uint32_t rho = 0;
  uint32_t floor = 0;
  mtr::CMat h;         // masked
  mtr::LdlOut ldl;
  mtr::Record expect;
};

struct Done {
  int tenant;
  int jid;
  int nfloor;
  bool fault;
};

mtr::CMat channel(mtr::Rng& rng, double scale, bool twins) {
  mtr::CMat h = mtr::quantize16(mtr::rayleigh(rng, kAnt, kLay), scale);
  if (twins) {
    for (int a = 0; a < kAnt; ++a) h[a * kLay + 1] = h[a * kLay + 0];
  }
  return h;
}

// A ZF group is regularized with the alpha of its sigma^2 and P in place of rho.
Group make_group(mtr::Rng& rng, const std::string& name, int tenant, int jid, int index, bool last,
                 int layers, unsigned mask, int base, bool twins, uint32_t rho, uint32_t floor,
                 int kind = mtr::KIND_MMSE, uint32_t zf_sigma2 = 0, uint32_t zf_power = 0, int ngroups = 1,
                 int* auto_used = nullptr, uint32_t auto_thr = 0, int auto_budget = 0) {
  const mtr::Sizes sz = sizes();
  Group g;
  g.name = name;
  g.tenant = tenant;
  g.jid = jid;
  g.index = index;
  g.last = last;
  g.layers = layers;
  g.mask = mask;
  g.base = base;
  g.kind = kind;
  g.zf_power = zf_power;
  g.rho = (kind == mtr::KIND_ZF) ? mtr::zf_alpha_fixed(layers, zf_sigma2, zf_power) : rho;
  g.floor = floor;
  const double scale = 200.0 + rng.uniform() * 6000.0;
  const mtr::CMat raw = channel(rng, scale, twins);
  g.h = mtr::mask_h(sz, raw, mask, layers);
  const mtr::GramOut gram = mtr::gram(sz, raw, mask, layers, g.rho, floor);
  g.ldl = mtr::ldl(sz, gram, layers);
  mtr::FiltParams params;
  params.kind = kind;
  params.layers = layers;
  params.mask = mask;
  params.rho = g.rho;
  params.zf_power = zf_power;
  g.ngroups = ngroups;
  int slot = index;
  if (kind == mtr::KIND_AUTO) {
    g.auto_thr = auto_thr;
    g.auto_budget = auto_budget;
    g.auto_admm = mtr::filt_auto_choose(g.ldl, auto_thr, *auto_used, auto_budget);
    slot = *auto_used;
    if (g.auto_admm) ++*auto_used;
    params.auto_use_admm = g.auto_admm;
  }
  g.side_addr = (base + kRecWords * ngroups + kSideWords * slot) & (kCmemDepth - 1);
  params.admm_slot = slot;
  params.side_addr = g.side_addr;
  g.expect = mtr::filt(sz, g.ldl, raw, params);
  return g;
}

// SINR OF THE FLOORED TWIN LAYER
using Cd = std::complex<double>;

struct Sinr {
  double header = 0.0;
  double inputs = 0.0;
  double ideal = 0.0;
  double built = 0.0;
  double mu = 0.0;
  double v = 0.0;
};

double decibel(double x) { return 10.0 * std::log10(x); }

// Header SINR of layer k and three references in double: the variance formula on the integer
// inputs of mtr_filt, the floored MMSE filter from the integer H, rho and floor, and the written
// coefficients applied to H.
Sinr twin_sinr(const Group& g, const mtr::Record& rec, int k) {
  const mtr::Sizes sz = sizes();
  const int n = g.layers;
  const mtr::Header hd = mtr::header_unpack(sz, rec.words[0]);
  Sinr out;
  out.mu = hd.mu[k] / 32768.0;
  out.v = hd.v[k] * std::ldexp(1.0, hd.vexp - 16);
  out.header = out.mu * out.mu / out.v;

  auto hval = [&](int a, int l) {
    const mtr::CInt& e = g.h[a * kLay + l];
    return Cd(static_cast<double>(e.re), static_cast<double>(e.im));
  };
  const double rho = g.rho;
  std::vector<Cd> a(n * n);
  for (int i = 0; i < n; ++i)
    for (int j = 0; j < n; ++j) {
      Cd sum = 0.0;
      for (int ant = 0; ant < kAnt; ++ant) sum += std::conj(hval(ant, i)) * hval(ant, j);
      a[i * n + j] = sum + (i == j ? rho : 0.0);
    }

  // LDL with the floored pivots, giving delta
  std::vector<Cd> m = a;
  std::vector<double> delta(n, 0.0);
  const double floor = std::max<double>(g.floor, 1.0);
  for (int p = 0; p < n; ++p) {
    const double piv = m[p * n + p].real();
    const double d = piv < floor ? floor : piv;
    delta[p] = d - piv;
    for (int i = p + 1; i < n; ++i)
      for (int j = p + 1; j < n; ++j) m[i * n + j] -= m[i * n + p] * m[p * n + j] / d;
  }

  // B = (A + diag(delta))^-1 by Gauss-Jordan
  std::vector<Cd> work(n * 2 * n, 0.0);
  for (int i = 0; i < n; ++i) {
    for (int j = 0; j < n; ++j) work[i * 2 * n + j] = a[i * n + j] + (i == j ? delta[i] : 0.0);
    work[i * 2 * n + n + i] = 1.0;
  }
  for (int c = 0; c < n; ++c) {
    int best = c;
    for (int r = c + 1; r < n; ++r)
      if (std::abs(work[r * 2 * n + c]) > std::abs(work[best * 2 * n + c])) best = r;
    for (int j = 0; j < 2 * n; ++j) std::swap(work[c * 2 * n + j], work[best * 2 * n + j]);
    const Cd pivot = work[c * 2 * n + c];
    for (int j = 0; j < 2 * n; ++j) work[c * 2 * n + j] /= pivot;
    for (int r = 0; r < n; ++r) {
      if (r == c) continue;
      const Cd f = work[r * 2 * n + c];
      for (int j = 0; j < 2 * n; ++j) work[r * 2 * n + j] -= f * work[c * 2 * n + j];
    }
  }
  auto b = [&](int i, int j) { return work[i * 2 * n + n + j]; };

  const double mu = 1.0 - (rho + delta[k]) * b(k, k).real();
  double noise = 0.0;
  for (int ant = 0; ant < kAnt; ++ant) {
    Cd w = 0.0;
    for (int j = 0; j < n; ++j) w += b(k, j) * std::conj(hval(ant, j));
    noise += rho * std::norm(w);
  }
  double intf = 0.0;
  for (int j = 0; j < n; ++j) {
    if (j == k) continue;
    const double s = rho + delta[j];
    intf += std::norm(b(k, j)) * s * s;
  }
  out.ideal = mu * mu / (noise + intf);

  // the same formula in double from the integer inputs of mtr_filt: L^-1, D^-1, delta, N(rho), E
  const mtr::LdlOut& l = g.ldl;
  auto linv = [&](int r, int c) {
    if (c == r) return Cd(1.0, 0.0);
    if (c > r) return Cd(0.0, 0.0);
    const mtr::CInt& e = l.linv[r * kLay + c];
    return Cd(std::ldexp(static_cast<double>(e.re), -18), std::ldexp(static_cast<double>(e.im), -18));
  };
  auto binv = [&](int i, int j) {
    Cd sum = 0.0;
    for (int p = 0; p < n; ++p) {
      const double dinv = std::ldexp(static_cast<double>(l.dinv[p]), -(1 + l.dinv_exp[p]));
      sum += std::conj(linv(p, i)) * dinv * linv(p, j);
    }
    return sum;
  };
  const double nrho = std::ldexp(static_cast<double>(l.nrho), -22);
  const mtr::CMat coef = mtr::record_coefs(sz, rec);
  const double unit = std::ldexp(1.0, -(hd.shift + 12));
  double wnorm = 0.0;
  for (int ant = 0; ant < kAnt; ++ant) {
    const mtr::CInt& e = coef[k * kAnt + ant];
    wnorm += std::norm(Cd(e.re * unit, e.im * unit));
  }
  const double mu_in = 1.0 - (nrho + std::ldexp(static_cast<double>(l.delta[k]), -22)) * binv(k, k).real();
  double v_in = nrho * std::ldexp(1.0, l.exp) * wnorm;
  for (int j = 0; j < n; ++j) {
    if (j == k) continue;
    const double sj = nrho + std::ldexp(static_cast<double>(l.delta[j]), -22);
    v_in += std::norm(binv(k, j)) * sj * sj;
  }
  out.inputs = mu_in * mu_in / v_in;

  // the coefficients as written, applied to H
  std::vector<Cd> gain(n, 0.0);
  for (int ant = 0; ant < kAnt; ++ant) {
    const mtr::CInt& e = coef[k * kAnt + ant];
    const Cd c(e.re * unit, e.im * unit);
    for (int j = 0; j < n; ++j) gain[j] += c * hval(ant, j);
  }
  double built_intf = rho * wnorm + gain[k].imag() * gain[k].imag();
  for (int j = 0; j < n; ++j)
    if (j != k) built_intf += std::norm(gain[j]);
  out.built = gain[k].real() * gain[k].real() / built_intf;
  return out;
}

}  // namespace

int main(int argc, char** argv) {
  auto context = std::make_unique<VerilatedContext>();
  context->commandArgs(argc, argv);
  const char* seed_arg = context->commandArgsPlusMatch("seed=");
  const uint32_t seed = (seed_arg && *seed_arg) ? std::strtoul(seed_arg + 6, nullptr, 10) : 1;
  std::printf("mtr_filt ant %d lay %d seed %u\n", kAnt, kLay, seed);
  mtr::Rng rng(seed);
  const mtr::Sizes sz = sizes();
  auto dut = std::make_unique<Vmtr_filt>(context.get());
  int errors = 0;

  auto fail = [&](const std::string& what) {
    if (errors++ < 20) std::printf("FAIL %s\n", what.c_str());
  };

  // STIMULUS
  // Random jobs over four tenants, then a back-to-back run of full groups for the throughput check.
  std::vector<Group> groups;
  std::vector<Done> expect_done;
  // +auto runs only AUTO jobs, whose expected choices come from the model's AUTO rule.
  const char* auto_arg = context->commandArgsPlusMatch("auto");
  const bool auto_run = auto_arg && *auto_arg;
  const unsigned full_mask = (kAnt >= 64) ? 0xF : 0xF;
  int jid = 0;
  // Job 10 is two identical users with the second pivot raised to the floor.
  for (int job = 0; job < (auto_run ? 0 : 11); ++job) {
    const int tenant = job % kTen;
    const int ngroups = 1 + rng.below(3);
    const int layers = (job % 3 == 0 || job == 10) ? kLay : 1 + rng.below(kLay);
    unsigned mask = 1u + static_cast<unsigned>(rng.below(15));
    const bool fault = (job == 7);
    const bool twin_floor = (job == 10);
    const bool twins = ((job % 4 == 1) && layers >= 2) || twin_floor;
    const uint32_t rho = twin_floor ? (1u << 20) : (1u << (4 + rng.below(16)));
    const uint32_t floor = twin_floor ? (rho << 4) : (job % 5 == 2) ? (1u << 30) : ((job % 5 == 4) ? rho : 0u);
    if (twin_floor) mask = 0xF;
    int nfloor = 0;
    for (int g = 0; g < ngroups; ++g) {
      Group grp = make_group(rng, "job" + std::to_string(job) + "/g" + std::to_string(g), tenant,
                             jid, g, g == ngroups - 1, layers, mask, (kCmemDepth / 4) * tenant + (fault ? kCmemDepth / 8 : 0), twins, rho,
                             floor);
      grp.fault = fault;
      grp.twin_check = twin_floor;
      if (grp.ldl.floor_hit) ++nfloor;
      groups.push_back(grp);
    }
    expect_done.push_back(Done{tenant, jid, nfloor, fault});
    jid = (jid + 1) % 16;
  }
  // ZF precoder jobs with powers and noise from small to full scale.
  for (int job = 0; job < (auto_run ? 0 : 4); ++job) {
    const int tenant = (job * 3) % kTen;
    const int ngroups = 1 + rng.below(3);
    const int layers = (job == 0) ? kLay : 1 + rng.below(kLay);
    const unsigned mask = (job == 1) ? 0x5u : 0xFu;
    const uint32_t power = static_cast<uint32_t>(rng.next() >> (33 + rng.below(16)));
    const uint32_t sigma2 = (job == 3) ? 0u : static_cast<uint32_t>(rng.next() >> (32 + rng.below(24)));
    int nfloor = 0;
    for (int g = 0; g < ngroups; ++g) {
      Group grp = make_group(rng, "zf" + std::to_string(job) + "/g" + std::to_string(g), tenant, jid, g,
                             g == ngroups - 1, layers, mask, (kCmemDepth / 4) * tenant + 3 * kRecWords, false, 0,
                             (job == 2) ? (1u << 24) : 0u, mtr::KIND_ZF, sigma2, power);
      if (grp.ldl.floor_hit) ++nfloor;
      groups.push_back(grp);
    }
    expect_done.push_back(Done{tenant, jid, nfloor, false});
    jid = (jid + 1) % 16;
  }

  // ADMM jobs: matched filter coefficients, A^-1 side slot after the bank's records, T_k variance.
  for (int job = 0; job < (auto_run ? 0 : 3); ++job) {
    const int tenant = (job + 1) % kTen;
    const int ngroups = 1 + rng.below(3);
    const int layers = (job == 0) ? kLay : 1 + rng.below(kLay);
    const unsigned mask = (job == 2) ? 0xAu : 0xFu;
    const uint32_t rho = 1u << (6 + rng.below(14));
    const uint32_t floor = (job == 1) ? (1u << 26) : 0u;
    const int base = (kCmemDepth / 4) * tenant + kCmemDepth / 8 + 3 * kRecWords;
    int nfloor = 0;
    for (int g = 0; g < ngroups; ++g) {
      Group grp = make_group(rng, "admm" + std::to_string(job) + "/g" + std::to_string(g), tenant, jid, g,
                             g == ngroups - 1, layers, mask, base, job == 1, rho, floor, mtr::KIND_ADMM, 0, 0,
                             ngroups);
      if (grp.ldl.floor_hit) ++nfloor;
      groups.push_back(grp);
    }
    expect_done.push_back(Done{tenant, jid, nfloor, false});
    jid = (jid + 1) % 16;
  }

  // Soft reset of tenant 2 after the last beat of a one-group job, then a clean job of tenant 2. The
  // reset job waits until every earlier job is done, so that only its own group is in flight.
  const size_t jobs_before_reset = expect_done.size();
  if (!auto_run) {
    Group grp = make_group(rng, "reset/g0", 2, jid, 0, true, kLay, 0xF, (kCmemDepth / 4) * 2 + 6 * kRecWords,
                           false, 1u << 10, 0);
    grp.dropped = true;
    grp.wait_done = jobs_before_reset;
    groups.push_back(grp);
    jid = (jid + 1) % 16;
    int nfloor = 0;
    for (int g = 0; g < 2; ++g) {
      Group next = make_group(rng, "after reset/g" + std::to_string(g), 2, jid, g, g == 1, 1 + rng.below(kLay), 0xF,
                              (kCmemDepth / 4) * 2 + 7 * kRecWords, false, 1u << 11, 0);
      if (next.ldl.floor_hit) ++nfloor;
      groups.push_back(next);
    }
    expect_done.push_back(Done{2, jid, nfloor, false});
    jid = (jid + 1) % 16;
  }
  const size_t throughput_first = groups.size();
  const int throughput_groups = auto_run ? 0 : 8;
  // The rate bank of the layout build has no room for a side area.
  const bool rate_admm = kLay >= 16;
  for (int g = 0; g < throughput_groups; ++g) {
    Group grp = make_group(rng, "rate/g" + std::to_string(g), 1, jid, g, g == throughput_groups - 1,
                           kLay, full_mask, kCmemDepth / 4 + kCmemDepth / 8, false, 1u << 12, 0,
                           (g % 3 == 1) ? mtr::KIND_ZF : ((g % 3 == 2 && rate_admm) ? mtr::KIND_ADMM : mtr::KIND_MMSE), 1u << 14,
                           1u << 28, throughput_groups);
    groups.push_back(grp);
  }
  if (throughput_groups > 0) {
    int nfloor = 0;
    for (size_t i = throughput_first; i < groups.size(); ++i) nfloor += groups[i].ldl.floor_hit;
    expect_done.push_back(Done{1, jid, nfloor, false});
  }

  // AUTO jobs: every pivot under the threshold with a budget of two, none under it, a threshold
  // inside the pivot range, and a budget of zero.
  std::vector<int> expect_auto;  // tenant * 2 + admm, in group order
  for (int job = 0; job < (auto_run ? 6 : 0); ++job) {
    const int tenant = job % kTen;
    const int ngroups = 3 + rng.below(4);
    const int layers = (job < 2) ? kLay : 1 + rng.below(kLay);
    const uint32_t thr = (job == 0 || job == 3) ? 0xFFFFFFFFu : (job == 1) ? 0u
                                                                          : static_cast<uint32_t>(1u << (16 + rng.below(14)));
    const int budget = (job == 0) ? 2 : (job == 3) ? 0 : 1 + rng.below(4);
    int used = 0;
    int nfloor = 0;
    for (int g = 0; g < ngroups; ++g) {
      Group grp = make_group(rng, "auto" + std::to_string(job) + "/g" + std::to_string(g), tenant, jid, g,
                             g == ngroups - 1, layers, 0xF, (kCmemDepth / 4) * tenant + (job >= kTen ? kCmemDepth / 8 : 0),
                             (job == 4) && g == 1,
                             1u << (8 + rng.below(12)), 0, mtr::KIND_AUTO, 0, 0, ngroups, &used, thr, budget);
      if (grp.ldl.floor_hit) ++nfloor;
      expect_auto.push_back(tenant * 2 + (grp.auto_admm ? 1 : 0));
      groups.push_back(grp);
    }
    expect_done.push_back(Done{tenant, jid, nfloor, false});
    jid = (jid + 1) % 16;
  }
  // An AUTO group dropped by a soft reset and an AUTO job whose writes all fault send no AUTO
  // pulse, because neither header reaches cmem. A clean job of the reset tenant follows.
  if (auto_run) {
    int used = 0;
    Group lost = make_group(rng, "auto reset/g0", 2, jid, 0, true, kLay, 0xF, (kCmemDepth / 4) * 2 + kCmemDepth / 8, false,
                            1u << 12, 0, mtr::KIND_AUTO, 0, 0, 1, &used, 0xFFFFFFFFu, 4);
    lost.dropped = true;
    lost.wait_done = expect_done.size();
    groups.push_back(lost);
    jid = (jid + 1) % 16;
    for (int job = 0; job < 2; ++job) {
      const int tenant = job == 0 ? 2 : 3;
      const bool fault = (job == 1);
      const int ngroups = 2;
      int nfloor = 0;
      used = 0;
      for (int g = 0; g < ngroups; ++g) {
        Group grp = make_group(rng, "auto " + std::string(fault ? "fault" : "after reset") + "/g" + std::to_string(g),
                               tenant, jid, g, g == ngroups - 1, kLay, 0xF,
                               (kCmemDepth / 4) * tenant + kCmemDepth / 8 + (fault ? 0 : kCmemDepth / 16), false, 1u << 12, 0,
                               mtr::KIND_AUTO, 0, 0, ngroups, &used, 0xFFFFFFFFu, 1);
        grp.fault = fault;
        if (grp.ldl.floor_hit) ++nfloor;
        if (!fault) expect_auto.push_back(tenant * 2 + (grp.auto_admm ? 1 : 0));
        groups.push_back(grp);
      }
      expect_done.push_back(Done{tenant, jid, nfloor, fault});
      jid = (jid + 1) % 16;
    }
  }
  std::vector<int> got_auto;

  // RESET
  dut->clk = 0;
  dut->rst_n = 0;
  dut->ldl_flt_valid = 0;
  dut->ldl_flt_drop = 0;
  dut->csr_ten_rst_next = 0;
  dut->csr_ten_in_rst_next = 0;
  dut->ap_cm_rd_valid = 0;
  dut->ap_cm_rd_addr = 0;
  dut->cm_flt_fault = 0;
  dut->eval();
  for (int i = 0; i < 4; ++i) {
    dut->clk = 1;
    dut->eval();
    dut->clk = 0;
    dut->eval();
  }
  dut->rst_n = 1;
  dut->eval();

  // RUN
  std::vector<mtr::CMat> slot_h(4);
  std::vector<bool> slot_busy(4, false);
  std::map<int, int> slot_of_group;
  size_t next_group = 0;
  int next_row = 0;
  int feeding_slot = -1;
  std::map<int, mtr::Bits> written;  // cmem address -> word
  std::map<int, int> written_count;
  std::deque<std::pair<uint64_t, int>> faults;  // cycle, tenant
  std::vector<Done> got_done;
  std::vector<uint64_t> done_cycle;
  std::vector<uint64_t> group_done_cycle(groups.size(), 0);
  std::map<int, size_t> group_of_base_word;
  for (size_t i = 0; i < groups.size(); ++i) {
    group_of_base_word[groups[i].base + kRecWords * groups[i].index + kRecWords - 1] =
        static_cast<int>(i);
  }
  bool rate_phase = false;
  bool holding = false;
  int reset_left = 0;
  int reset_tenant = 0;
  int hb_addr = -1;
  uint64_t cycle = 0;
  uint64_t writes_taken = 0, writes_held = 0;
  int taken_addr = -1;  // address of the write taken in the cycle before
  mtr::Bits taken_data(kCmemW);

  for (; cycle < kWatchdog && got_done.size() < expect_done.size(); ++cycle) {
    rate_phase = next_group >= throughput_first;

    // ldl beats
    if (feeding_slot < 0 && next_group < groups.size() &&
        (!groups[next_group].dropped || got_done.size() >= groups[next_group].wait_done)) {
      for (int s = 0; s < 4; ++s) {
        if (!slot_busy[s]) {
          feeding_slot = s;
          slot_busy[s] = true;
          slot_h[s] = groups[next_group].h;
          slot_of_group[static_cast<int>(next_group)] = s;
          next_row = 0;
          break;
        }
      }
    }
    // A beat once offered is held until it is taken.
    const bool offer = feeding_slot >= 0 && (holding || rate_phase || rng.uniform() < 0.7);
    holding = offer;
    dut->ldl_flt_valid = offer;
    if (offer) {
      const Group& g = groups[next_group];
      const mtr::LdlOut& l = g.ldl;
      set_from(dut->ldl_flt_linv, mtr::ldl_linv_beat(sz, l, next_row));
      dut->ldl_flt_row = next_row;
      dut->ldl_flt_last = next_row == kLay - 1;
      dut->ldl_flt_dinv_mant = static_cast<uint32_t>(l.dinv[next_row]);
      dut->ldl_flt_dinv_exp = static_cast<uint32_t>(l.dinv_exp[next_row]);
      dut->ldl_flt_pivot = static_cast<uint32_t>(l.pivot[next_row]);
      dut->ldl_flt_delta = static_cast<uint32_t>(l.delta[next_row]);
      dut->ldl_flt_exp = static_cast<uint32_t>(l.exp);
      dut->ldl_flt_rho = static_cast<uint32_t>(l.nrho);
      dut->ldl_flt_minpiv = static_cast<uint32_t>(l.min_pivot);
      dut->ldl_flt_floor = l.floor_hit;
      dut->ldl_flt_tenant = g.tenant;
      dut->ldl_flt_jid = g.jid;
      dut->ldl_flt_group = g.index;
      dut->ldl_flt_lastg = g.last;
      dut->ldl_flt_kind = g.kind;
      dut->ldl_flt_ngroups = g.ngroups;
      dut->ldl_flt_auto_thr = g.auto_thr;
      dut->ldl_flt_admm_budget = static_cast<uint32_t>(g.auto_budget);
      dut->ldl_flt_zf_power = g.zf_power;
      dut->ldl_flt_layers = g.layers;
      dut->ldl_flt_mask = g.mask;
      dut->ldl_flt_bank = 0;
      dut->ldl_flt_base = g.base;
      dut->ldl_flt_hslot = feeding_slot;
    }

    // H buffer read data, one cycle after the request
    if (hb_addr >= 0) {
      const int s = hb_addr / kAnt;
      const int a = hb_addr % kAnt;
      for (int l = 0; l < kLay; ++l) {
        const mtr::CInt& v = slot_h[s][a * kLay + l];
        set_bits(dut->gr_flt_hb_rdata, 32 * l, 16, static_cast<uint64_t>(v.re));
        set_bits(dut->gr_flt_hb_rdata, 32 * l + 16, 16, static_cast<uint64_t>(v.im));
      }
    }

    // cmem side
    dut->cm_flt_fault = 0;
    while (!faults.empty() && faults.front().first < cycle) faults.pop_front();
    if (!faults.empty() && faults.front().first == cycle) {
      dut->cm_flt_fault = 1;
      dut->cm_flt_fault_tenant = faults.front().second;
    }
    dut->eval();

    // Prefetch reads of mtr_apply, often on the sub-bank of the waiting write. In the throughput
    // run they keep off it, so that no write waits there.
    const bool keep_off = rate_phase && throughput_groups > 0;
    const int write_sub = static_cast<int>(dut->flt_cm_wr_addr) % kCmemSubs;
    const bool read = rng.uniform() < 0.6;
    int read_addr = static_cast<int>(rng.below(kCmemDepth));
    if (read && (keep_off ? read_addr % kCmemSubs == write_sub : rng.uniform() < 0.4)) {
      read_addr = read_addr - read_addr % kCmemSubs + (keep_off ? (write_sub + 1) % kCmemSubs : write_sub);
    }
    dut->ap_cm_rd_valid = read;
    dut->ap_cm_rd_addr = static_cast<uint32_t>(read_addr);
    dut->eval();

    // the collision rule of the coefficient memory
    const bool same_sub = read && read_addr % kCmemSubs == write_sub;
    const bool write_taken = dut->flt_cm_wr_valid && !same_sub;
    if (dut->flt_cm_wr_valid) {
      writes_taken += write_taken;
      writes_held += !write_taken;
      if (static_cast<int>(dut->flt_cm_wr_addr) == taken_addr &&
          get_bits(dut->flt_cm_wr_data, kCmemW) == taken_data) {
        fail("write presented again after it was taken, address " + std::to_string(taken_addr));
      }
    }
    taken_addr = write_taken ? static_cast<int>(dut->flt_cm_wr_addr) : -1;
    if (write_taken) taken_data = get_bits(dut->flt_cm_wr_data, kCmemW);

    // events of this cycle
    if (offer && dut->flt_ldl_ready) {
      holding = false;
      if (++next_row == kLay) {
        if (groups[next_group].dropped) {
          reset_left = 16;
          reset_tenant = groups[next_group].tenant;
        }
        ++next_group;
        feeding_slot = -1;
      }
    }
    hb_addr = dut->flt_gr_hb_re ? static_cast<int>(dut->flt_gr_hb_raddr) : -1;
    if (dut->flt_gr_hb_free) slot_busy[dut->flt_gr_hb_free_slot] = false;
    if (write_taken) {
      const int addr = static_cast<int>(dut->flt_cm_wr_addr);
      written[addr] = get_bits(dut->flt_cm_wr_data, kCmemW);
      ++written_count[addr];
      auto it = group_of_base_word.find(addr);
      if (it != group_of_base_word.end()) group_done_cycle[it->second] = cycle;
      const int tenant = static_cast<int>(dut->flt_cm_wr_tenant);
      for (const Group& g : groups) {
        if (g.fault && g.tenant == tenant && addr >= g.base &&
            addr < g.base + kRecWords * (g.index + 1)) {
          faults.push_back({cycle + 2, tenant});
          break;
        }
      }
    }
    if (dut->flt_csr_auto_valid) {
      if (dut->flt_csr_auto_bank != 0) fail("AUTO pulse bank");
      got_auto.push_back(static_cast<int>(dut->flt_csr_auto_tenant) * 2 + dut->flt_csr_auto_admm);
    }
    if (dut->flt_sch_est_done) {
      got_done.push_back(Done{static_cast<int>(dut->flt_sch_est_tenant),
                              static_cast<int>(dut->flt_sch_est_jid),
                              static_cast<int>(dut->flt_sch_est_nfloor),
                              static_cast<bool>(dut->flt_sch_est_fault)});
      done_cycle.push_back(cycle);
    }

    // Soft reset, driven a cycle ahead as mtr_csr gives it. The reset of a dropped group starts
    // in the cycle after its last beat and lasts 16 cycles.
    dut->csr_ten_rst_next = (reset_left == 16) ? (1u << reset_tenant) : 0;
    dut->csr_ten_in_rst_next = (reset_left > 0) ? (1u << reset_tenant) : 0;
    if (reset_left > 0) --reset_left;

    dut->clk = 1;
    dut->eval();
    dut->clk = 0;
    dut->eval();
  }

  if (cycle >= kWatchdog) fail("watchdog: " + std::to_string(got_done.size()) + " of " +
                               std::to_string(expect_done.size()) + " jobs done");

  // RECORDS
  // Groups of the throughput run share one bank, so only the last of each index survives.
  std::map<int, const Group*> final_group;
  for (const Group& g : groups) {
    if (g.dropped) {
      for (int w = 0; w < kRecWords; ++w) {
        if (written.count(g.base + kRecWords * g.index + w)) fail(g.name + " word " + std::to_string(w) + " written");
      }
      continue;
    }
    final_group[g.base + kRecWords * g.index] = &g;
  }
  int words_checked = 0;
  for (const auto& entry : final_group) {
    const Group& g = *entry.second;
    for (int w = 0; w < kRecWords; ++w) {
      const int addr = entry.first + w;
      auto it = written.find(addr);
      if (it == written.end()) {
        fail(g.name + " word " + std::to_string(w) + " never written");
        continue;
      }
      if (it->second != g.expect.words[w]) {
        fail(g.name + " word " + std::to_string(w) + "\n  got    " + it->second.hex() +
             "\n  expect " + g.expect.words[w].hex());
      }
      ++words_checked;
    }
    for (size_t w = 0; w < g.expect.side.size(); ++w) {
      const int addr = (g.side_addr + static_cast<int>(w)) & (kCmemDepth - 1);
      auto it = written.find(addr);
      if (it == written.end()) {
        fail(g.name + " side word " + std::to_string(w) + " never written");
      } else if (it->second != g.expect.side[w]) {
        fail(g.name + " side word " + std::to_string(w) + "\n  got    " + it->second.hex() + "\n  expect " +
             g.expect.side[w].hex());
      } else {
        ++words_checked;
      }
    }
  }

  // FLOORED TWIN
  for (const Group& g : groups) {
    if (!g.twin_check) continue;
    int k = -1;
    for (int l = 0; l < g.layers && k < 0; ++l)
      if (g.ldl.delta[l] > 0) k = l;
    if (k < 0) {
      fail(g.name + " no floored layer");
      continue;
    }
    mtr::Record rec;
    rec.words.assign(kRecWords, mtr::Bits(kCmemW));
    const int base = g.base + kRecWords * g.index;
    for (int w = 0; w < kRecWords; ++w) {
      auto it = written.find(base + w);
      if (it != written.end()) rec.words[w] = it->second;
    }
    const Sinr sinr = twin_sinr(g, rec, k);
    std::printf("floored twin layer %d: header SINR %.3f dB (mu %.6f, v %.4g), double from the same "
                "inputs %.3f dB, double from H %.3f dB, written coefficients on H %.3f dB\n",
                k, decibel(sinr.header), sinr.mu, sinr.v, decibel(sinr.inputs), decibel(sinr.ideal),
                decibel(sinr.built));
    if (!(std::fabs(decibel(sinr.header) - decibel(sinr.inputs)) <= 1.0)) {
      fail(g.name + " floored twin SINR differs from double by more than 1 dB");
    }
  }

  // COMPLETIONS
  if (got_done.size() != expect_done.size()) {
    fail("est_done count " + std::to_string(got_done.size()) + " expected " +
         std::to_string(expect_done.size()));
  }
  for (size_t i = 0; i < got_done.size() && i < expect_done.size(); ++i) {
    const Done& a = got_done[i];
    const Done& e = expect_done[i];
    if (a.tenant != e.tenant || a.jid != e.jid || a.nfloor != e.nfloor || a.fault != e.fault) {
      char text[160];
      std::snprintf(text, sizeof(text),
                    "est_done %zu: tenant %d jid %d nfloor %d fault %d, expected %d %d %d %d", i,
                    a.tenant, a.jid, a.nfloor, a.fault, e.tenant, e.jid, e.nfloor, e.fault);
      fail(text);
    }
  }

  // AUTO CHOICES
  if (got_auto != expect_auto) {
    fail("AUTO pulses: " + std::to_string(got_auto.size()) + " seen, " + std::to_string(expect_auto.size()) +
         " expected, or a choice differs");
  }

  // THROUGHPUT
  uint64_t worst = 0;
  for (size_t i = throughput_first + 1; i < throughput_first + throughput_groups; ++i) {
    worst = std::max(worst, group_done_cycle[i] - group_done_cycle[i - 1]);
  }
  std::printf("records %d words checked, %zu jobs, %" PRIu64 " cycles, worst group interval %" PRIu64
              " cycles\n",
              words_checked, got_done.size(), cycle, worst);
  std::printf("cmem writes: %" PRIu64 " taken, %" PRIu64 " held by a read on their sub-bank\n", writes_taken,
              writes_held);
  if (writes_held == 0) fail("no write held by a read on its sub-bank");
  if (worst > kGroupBudget) fail("group interval above " + std::to_string(kGroupBudget));

  dut->final();
  if (errors == 0) {
    std::printf("PASS mtr_filt\n");
    return 0;
  }
  std::printf("FAIL mtr_filt, %d errors\n", errors);
  return 1;
}

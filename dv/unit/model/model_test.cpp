#include <cmath>
#include <cstdio>
#include <cstdlib>
#include <functional>
#include <string>

#include "check.h"
#include "mtr_model.h"

using namespace mtr;

int g_failures = 0;
int g_checks = 0;

// RECIPROCAL AND INVERSE SQUARE ROOT

static void test_recip() {
  CHECK(recip_table(0) == 65408, "T[0] %d", recip_table(0));
  CHECK(recip_table(255) == 32800, "T[255] %d", recip_table(255));
  CHECK(recip(0).mant == 0 && recip(0).exp == 0, "recip(0)");

  // Powers of two land within 2^-17 of 2^23.
  for (int p = 0; p < 40; ++p) {
    MantExp r = recip(uint64_t(1) << p);
    CHECK(std::abs(r.mant - (1 << 23)) <= 64 && r.exp == p, "recip(2^%d) mant %lld exp %d", p, (long long)r.mant,
          r.exp);
  }

  // Every 24-bit mantissa within 2^-17 relative.
  double worst = 0.0;
  for (uint64_t f = 1u << 23; f < (1u << 24); f += 7) {
    MantExp r = recip(f);
    double got = r.mant * std::ldexp(1.0, -(23 + r.exp));
    double rel = std::fabs(got * static_cast<double>(f) - 1.0);
    if (rel > worst) worst = rel;
    if (r.mant < (1 << 22) - 8 || r.mant > (1 << 23)) {
      CHECK(false, "recip(%llu) mant %lld out of range", (unsigned long long)f, (long long)r.mant);
      break;
    }
  }
  CHECK(worst < std::ldexp(1.0, -17), "recip worst relative error %g", worst);

  // Wide and narrow inputs truncate and shift as the mantissa rule says.
  MantExp wide = recip(3000000000ull);
  CHECK(std::fabs(wide.mant * std::ldexp(1.0, -(23 + wide.exp)) * 3e9 - 1.0) < 1e-5, "recip(3e9)");
  MantExp small = recip(3);
  CHECK(small.exp == 1 && std::fabs(small.mant * std::ldexp(1.0, -24) * 3 - 1.0) < 1e-5, "recip(3)");
}

static void test_rsqrt() {
  CHECK(rsqrt(0).mant == 0 && rsqrt(0).exp == 0, "rsqrt(0)");
  CHECK(rsqrt_table(0) == 65408, "R[0] %d", rsqrt_table(0));   // 2^16 / sqrt(1 + 1/256)
  double worst = 0.0;
  for (uint64_t x = 1; x < (uint64_t(1) << 32); x = x * 3 + 1) {
    MantExp r = rsqrt(x);
    double got = r.mant * std::ldexp(1.0, -(23 + r.exp));
    double rel = std::fabs(got * std::sqrt(static_cast<double>(x)) - 1.0);
    if (rel > worst) worst = rel;
  }
  for (uint64_t f = 1u << 23; f < (1u << 25); f += 13) {
    MantExp r = rsqrt(f);
    double rel = std::fabs(r.mant * std::ldexp(1.0, -(23 + r.exp)) * std::sqrt(static_cast<double>(f)) - 1.0);
    if (rel > worst) worst = rel;
  }
  CHECK(worst < 1e-5, "rsqrt worst relative error %g", worst);
  MantExp four = rsqrt(4);
  CHECK(four.exp == 1, "rsqrt(4) exp %d", four.exp);
}

// GRAM

static void test_gram() {
  Sizes sz = full_sizes();
  CMat h(sz.ant * sz.lay);
  h[0].re = 1000;   // H[0][0]
  GramOut g = gram(sz, h, 0xF, 16, 0, 0);
  // m = 10^6 has 20 bits, so s = -2 and N(10^6) = 4 * 10^6.
  CHECK(g.exp == 20, "exp %d", g.exp);
  CHECK(g.g[0].re == 4000000 && g.g[0].im == 0, "N(G00) %lld", (long long)g.g[0].re);
  CHECK(g.norm[0] == 1000000, "norm0");

  // Masked antenna group and layers above L contribute nothing.
  Rng rng(5);
  CMat r(sz.ant * sz.lay);
  for (auto& e : r) {
    e.re = rng.below(65536) - 32768;
    e.im = rng.below(65536) - 32768;
  }
  GramOut gm = gram(sz, r, 0x5, 10, 12345, 77);
  for (int i = 0; i < sz.lay; ++i)
    for (int j = i; j < sz.lay; ++j) {
      long double re = 0, im = 0;
      if (j < 10)
        for (int a = 0; a < sz.ant; ++a) {
          if (!((0x5 >> (a / 16)) & 1)) continue;
          const CInt& x = r[a * sz.lay + i];
          const CInt& y = r[a * sz.lay + j];
          re += (long double)x.re * y.re + (long double)x.im * y.im;
          im += (long double)x.re * y.im - (long double)x.im * y.re;
        }
      if (i >= 10) re = im = 0;
      CHECK(gm.graw[i * sz.lay + j].re == (int64_t)re && gm.graw[i * sz.lay + j].im == (int64_t)im,
            "graw %d %d", i, j);
    }
  int64_t gmax = 0;
  for (int i = 0; i < 10; ++i) gmax = std::max<int64_t>(gmax, gm.graw[i * sz.lay + i].re);
  int bits = 0;
  for (uint64_t m = gmax + 12345; m; m >>= 1) ++bits;
  CHECK(gm.exp == bits, "exp %d want %d", gm.exp, bits);
  int64_t n01 = gm.graw[1].re;
  int s = bits - 22;
  CHECK(gm.g[1].re == (int64_t)std::floor(n01 / std::ldexp(1.0, s) + 0.5), "N rounding");
  CHECK(gm.nrho == (12345 + (1 << (s - 1))) >> s, "N(rho)");

  // Ranking: descending norm, ties to the lower index.
  std::vector<uint64_t> norm = {5, 9, 9, 1, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0, 7};
  std::vector<int> rank = rank_users(sz, norm);
  std::vector<int> want = {1, 2, 15, 0, 3, 4, 5, 6, 7, 8, 9, 10, 11, 12, 13, 14};
  CHECK(rank == want, "ranking");
  std::array<uint32_t, 2> regs = rank_registers(want);
  CHECK(regs[0] == 0x65430F21u && regs[1] == 0xEDCBA987u, "rank registers %08x %08x", regs[0], regs[1]);
}

// LDL

// Rebuild (A + diag(delta))^-1 = L^-H D^-1 L^-1 in double from the boundary fields.
static std::vector<std::complex<double>> ldl_inverse(const Sizes& sz, const LdlOut& l) {
  const int n = sz.lay;
  std::vector<std::complex<double>> b(n * n), inv(n * n);
  for (int i = 0; i < n; ++i)
    for (int c = 0; c < n; ++c) {
      if (c == i)
        b[i * n + c] = 1.0;
      else if (c < i)
        b[i * n + c] = std::complex<double>(l.linv[i * n + c].re, l.linv[i * n + c].im) / 262144.0;
    }
  for (int i = 0; i < n; ++i)
    for (int j = 0; j < n; ++j) {
      std::complex<double> s = 0;
      for (int k = 0; k < n; ++k) {
        double dinv = l.dinv[k] * std::ldexp(1.0, -(1 + l.dinv_exp[k]));
        s += std::conj(b[k * n + i]) * dinv * b[k * n + j];
      }
      inv[i * n + j] = s;
    }
  return inv;
}

static void test_ldl_identity() {
  Sizes sz = full_sizes();
  CMat h(sz.ant * sz.lay);
  for (int l = 0; l < sz.lay; ++l) h[l * sz.lay + l].re = 1;   // G = I
  GramOut g = gram(sz, h, 0xF, 16, 0, 0);
  CHECK(g.exp == 1, "exp %d", g.exp);
  LdlOut l = ldl(sz, g, 16);
  for (int k = 0; k < sz.lay; ++k) {
    CHECK(l.pivot[k] == (1 << 21), "pivot %d", k);
    CHECK(l.delta[k] == 0, "delta %d", k);
    // D^-1 of the normalized pivot 1/2 is 2.
    double dinv = l.dinv[k] * std::ldexp(1.0, -(1 + l.dinv_exp[k]));
    CHECK(l.dinv_exp[k] == 21 && std::fabs(dinv - 2.0) < 2e-5, "dinv %d %g", k, dinv);
    for (int c = 0; c < sz.lay; ++c) CHECK(l.linv[k * sz.lay + c] == CInt{}, "linv %d %d", k, c);
  }
  CHECK(!l.floor_hit && l.min_pivot == (1 << 21), "flags");

  // Layers above L get the unit pivot.
  LdlOut l4 = ldl(sz, g, 4);
  CHECK(l4.pivot[3] == (1 << 21) && l4.pivot[4] == (1 << 22), "pivot beyond L");
}

static void test_ldl_random() {
  Sizes sz = full_sizes();
  Rng rng(11);
  double worst = 0.0;
  for (int trial = 0; trial < 50; ++trial) {
    DMat hd = rayleigh(rng, sz.ant, sz.lay);
    CMat h = quantize16(hd, 2000.0);
    const uint32_t rho = 64 * 2000u * 2000u / 100;   // 20 dB below the average Gram diagonal
    GramOut g = gram(sz, h, 0xF, 16, rho, 0);
    LdlOut l = ldl(sz, g, 16);
    CHECK(!l.floor_hit, "trial %d floored", trial);
    // Reference: inverse of the normalized regularized Gram in double.
    DMat a(sz.lay * sz.lay);
    for (int i = 0; i < sz.lay; ++i)
      for (int j = 0; j < sz.lay; ++j) {
        const CInt& e = i <= j ? g.g[i * sz.lay + j] : g.g[j * sz.lay + i];
        CDouble v(e.re, i <= j ? e.im : -e.im);
        if (i == j) v += static_cast<double>(g.nrho);
        a[i * sz.lay + j] = v / 4194304.0;
      }
    std::vector<std::complex<double>> inv = ldl_inverse(sz, l);
    // inv * a should be the identity.
    for (int i = 0; i < sz.lay; ++i)
      for (int j = 0; j < sz.lay; ++j) {
        CDouble s = 0;
        for (int k = 0; k < sz.lay; ++k) s += inv[i * sz.lay + k] * a[k * sz.lay + j];
        double err = std::abs(s - (i == j ? 1.0 : 0.0));
        if (err > worst) worst = err;
      }
  }
  CHECK(worst < 2e-3, "A^-1 A worst deviation %g", worst);
}

static void test_ldl_floor() {
  // Two identical users make the Gram singular, so pivot 1 falls to the floor.
  Sizes sz = full_sizes();
  Rng rng(3);
  CMat h = quantize16(rayleigh(rng, sz.ant, sz.lay), 1000.0);
  for (int a = 0; a < sz.ant; ++a) h[a * sz.lay + 1] = h[a * sz.lay + 0];
  const uint32_t floor = 64 * 1000 * 1000 / 50;
  GramOut g = gram(sz, h, 0xF, 4, 0, floor);
  LdlOut l = ldl(sz, g, 4);
  CHECK(l.floor_hit, "not floored");
  CHECK(l.k_first == 1 && l.n_floor >= 1, "k_first %d n_floor %d", l.k_first, l.n_floor);
  CHECK(l.pivot[1] == g.nfloor && l.delta[1] > 0, "pivot 1 %lld floor %lld", (long long)l.pivot[1],
        (long long)g.nfloor);
  CHECK(l.min_pivot == g.nfloor, "min pivot");
  CHECK(l.delta[0] == 0 && l.pivot[0] == g.g[0].re, "pivot 0");
  // {1'b0, jid, 2'b0, k_first, n_floor}
  CHECK(pivot_event_info(l, 9) == ((9u << 11) | (1u << 5) | static_cast<uint32_t>(l.n_floor)), "pivot info");
}

// FILTER RECORD

static DMat invert(DMat a, int n) {
  DMat inv(n * n, 0.0);
  for (int i = 0; i < n; ++i) inv[i * n + i] = 1.0;
  for (int c = 0; c < n; ++c) {
    int p = c;
    for (int r = c + 1; r < n; ++r)
      if (std::abs(a[r * n + c]) > std::abs(a[p * n + c])) p = r;
    for (int k = 0; k < n; ++k) {
      std::swap(a[p * n + k], a[c * n + k]);
      std::swap(inv[p * n + k], inv[c * n + k]);
    }
    CDouble d = 1.0 / a[c * n + c];
    for (int k = 0; k < n; ++k) {
      a[c * n + k] *= d;
      inv[c * n + k] *= d;
    }
    for (int r = 0; r < n; ++r)
      if (r != c) {
        CDouble f = a[r * n + c];
        for (int k = 0; k < n; ++k) {
          a[r * n + k] -= f * a[c * n + k];
          inv[r * n + k] -= f * inv[c * n + k];
        }
      }
  }
  return inv;
}

// Double filter of A + diag(extra) over the first L layers of an integer H: W (L x ANT), gain, variance.
static void double_filter(const Sizes& sz, const CMat& h, int layers, double rho, const std::vector<double>& extra,
                          DMat& w, std::vector<double>& mu, std::vector<double>& var) {
  const int n = layers;
  auto hh = [&](int a, int l) { return CDouble(h[a * sz.lay + l].re, h[a * sz.lay + l].im); };
  DMat a(n * n);
  for (int i = 0; i < n; ++i)
    for (int j = 0; j < n; ++j) {
      CDouble s = 0;
      for (int r = 0; r < sz.ant; ++r) s += std::conj(hh(r, i)) * hh(r, j);
      a[i * n + j] = s + (i == j ? rho + extra[i] : 0.0);
    }
  DMat b = invert(a, n);
  w.assign(n * sz.ant, 0.0);
  for (int k = 0; k < n; ++k)
    for (int r = 0; r < sz.ant; ++r)
      for (int j = 0; j < n; ++j) w[k * sz.ant + r] += b[k * n + j] * std::conj(hh(r, j));
  mu.assign(n, 0.0);
  var.assign(n, 0.0);
  for (int k = 0; k < n; ++k) {
    double wn = 0;
    for (int r = 0; r < sz.ant; ++r) wn += std::norm(w[k * sz.ant + r]);
    var[k] = rho * wn;
    for (int j = 0; j < n; ++j) {
      CDouble t = 0;
      for (int r = 0; r < sz.ant; ++r) t += w[k * sz.ant + r] * hh(r, j);
      if (j == k)
        mu[k] = t.real();
      else
        var[k] += std::norm(t);
    }
  }
}

// Noise variance as the group sees it: rho rounded to the 22 fraction bits of N(rho) at the block exponent E.
static double group_rho(const Sizes& sz, const CMat& h, int layers, double rho) {
  double m = 0;
  for (int l = 0; l < layers; ++l) {
    double g = 0;
    for (int a = 0; a < sz.ant; ++a) g += std::norm(CDouble(h[a * sz.lay + l].re, h[a * sz.lay + l].im));
    m = std::max(m, g);
  }
  const int e = std::ilogb(m + rho) + 1;
  return e <= 22 ? rho : std::floor(std::ldexp(rho, 22 - e) + 0.5) * std::ldexp(1.0, e - 22);
}

// The v fields share one exponent, so a layer far below the largest is only known to half an LSB of the
// largest field, which is at most 2^-16 of the largest variance. Returns the worst SINR distance in dB.
static double check_record(const Sizes& sz, const Record& rec, const CMat& h, int layers, double rho,
                           const std::vector<double>& extra, const char* name, double w_db, double mu_tol,
                           double v_tol, double sinr_db) {
  DMat w;
  std::vector<double> mu, var;
  double_filter(sz, h, layers, group_rho(sz, h, layers, rho), extra, w, mu, var);
  Header hd = header_unpack(sz, rec.words[0]);
  CMat c = record_coefs(sz, rec);
  double err = 0, sig = 0;
  for (int k = 0; k < sz.lay; ++k)
    for (int a = 0; a < sz.ant; ++a) {
      CDouble got = CDouble(c[k * sz.ant + a].re, c[k * sz.ant + a].im) * std::ldexp(1.0, -(hd.shift + 12));
      CDouble want = k < layers ? w[k * sz.ant + a] : 0.0;
      err += std::norm(got - want);
      sig += std::norm(want);
    }
  double db = 10 * std::log10(err / sig);
  CHECK(db < w_db, "%s coefficient error %.1f dB", name, db);
  CHECK(hd.layers == layers && hd.kind == KIND_MMSE, "%s header", name);
  double vmax = 0, worst = 0;
  for (int k = 0; k < layers; ++k) vmax = std::max(vmax, var[k]);
  for (int k = 0; k < layers; ++k) {
    double got_mu = hd.mu[k] / 32768.0;
    double got_v = hd.v[k] * std::ldexp(1.0, hd.vexp - 16);
    CHECK(std::fabs(got_mu - mu[k]) < mu_tol, "%s mu %d %g want %g", name, k, got_mu, mu[k]);
    CHECK(std::fabs(got_v - var[k]) < v_tol * var[k] + std::ldexp(vmax, -16), "%s v %d %g want %g", name, k,
          got_v, var[k]);
    double got_sinr = 10 * std::log10(got_mu * got_mu / got_v);
    double want_sinr = 10 * std::log10(mu[k] * mu[k] / var[k]);
    double dist = std::fabs(got_sinr - want_sinr);
    if (!(dist <= worst)) worst = dist;
    CHECK(dist < sinr_db, "%s SINR %d %.3f dB want %.3f dB", name, k, got_sinr, want_sinr);
  }
  for (int k = layers; k < sz.lay; ++k) CHECK(hd.mu[k] == 0 && hd.v[k] == 0, "%s fields beyond L", name);
  return worst;
}

static void test_filt() {
  Sizes sz = full_sizes();
  Rng rng(17);
  TenantCfg cfg;
  cfg.bundle = BUN_2;
  Desc d;
  d.type = JOB_EST;
  d.prb0 = 0;
  d.nprb = 2;
  for (int trial = 0; trial < 20; ++trial) {
    d.layers = trial < 10 ? 16 : 1 + rng.below(16);
    d.mask = trial < 10 ? 0xF : 0x3;
    if (d.layers > 32) d.layers = 32;
    CMat h = mask_h(sz, quantize16(rayleigh(rng, sz.ant, sz.lay), 500.0 + 3000.0 * rng.uniform()), d.mask, d.layers);
    double gavg = 0;
    for (int a = 0; a < sz.ant; ++a) gavg += std::norm(CDouble(h[a * sz.lay].re, h[a * sz.lay].im));
    cfg.rho = static_cast<uint32_t>(gavg / std::pow(10.0, (5 + rng.below(25)) / 10.0));
    Bank bank = est_job(sz, d, cfg, {h});
    CHECK(bank.records.size() == 1 && bank.words.size() == 25 && bank.floored == 0, "bank shape");
    check_record(sz, bank.records[0], h, d.layers, cfg.rho, std::vector<double>(d.layers, 0.0), "random", -45,
                 2e-4, 2e-3, 0.02);
  }

  // Two identical users: the floor loads pivot 1 and the header describes the loaded filter.
  CMat h = quantize16(rayleigh(rng, sz.ant, sz.lay), 2000.0);
  for (int a = 0; a < sz.ant; ++a) h[a * sz.lay + 5] = h[a * sz.lay + 2];
  cfg.rho = 64 * 2000 * 2000 / 1000;
  cfg.floor = 64 * 2000 * 2000 / 20;
  d.layers = 16;
  d.mask = 0xF;
  GramOut g = gram(sz, h, 0xF, 16, cfg.rho, cfg.floor);
  LdlOut l = ldl(sz, g, 16);
  CHECK(l.floor_hit && l.k_first == 5, "identical users floored at %d", l.k_first);
  std::vector<double> extra(16);
  for (int k = 0; k < 16; ++k) extra[k] = l.delta[k] * std::ldexp(1.0, g.exp - 22);
  Bank bank = est_job(sz, d, cfg, {h});
  CHECK(bank.floored == 1, "floored count");
  CHECK(header_unpack(sz, bank.records[0].words[0]).floor_hit, "floor bit");
  // Both copies of the user sit near 0 dB, and the floored one has a gain near 0.02.
  double floored_db = check_record(sz, bank.records[0], h, 16, cfg.rho, extra, "floored", -40, 1e-3, 1e-2, 1.0);
  std::printf("note: identical users, worst SINR distance to double %.3f dB\n", floored_db);

  // Bank image: group g at 25 g, side area kept empty for MMSE records of an AUTO bank.
  cfg.floor = 0;
  cfg.admm_budget = 2;
  Desc e = d;
  e.prb0 = 2;
  e.nprb = 5;   // groups 1, 2 and 3 of the 2-PRB grid
  e.kind = KIND_AUTO;
  std::vector<CMat> hs;
  for (int i = 0; i < 3; ++i) hs.push_back(quantize16(rayleigh(rng, sz.ant, sz.lay), 1500.0));
  Bank auto_bank = est_job(sz, e, cfg, hs);
  CHECK(auto_bank.words.size() == 3 * 25 + 2 * 6, "AUTO bank size %zu", auto_bank.words.size());
  CHECK(auto_bank.words[50] == auto_bank.records[2].words[0], "record placement");
  CHECK(auto_bank.words[75] == Bits(1024), "side area empty");
}

// APPLY

static Record blank_record(const Sizes& sz, int shift, int layers) {
  Record r;
  r.words.assign(sz.rec_words(), Bits(sz.cmem_w()));
  Header h;
  h.shift = shift;
  h.layers = layers;
  r.words[0] = header_pack(sz, h);
  return r;
}

// Placed by hand: coefficient n at bits [24n +: 24] of words 1.. as one vector.
static void set_coef(const Sizes& sz, Record& r, int k, int a, int re, int im) {
  const int bit = 24 * (k * sz.ant + a);
  const uint64_t v = (static_cast<uint64_t>(re) & 0xFFF) | ((static_cast<uint64_t>(im) & 0xFFF) << 12);
  for (int i = 0; i < 24; ++i) r.words[1 + (bit + i) / sz.cmem_w()].set((bit + i) % sz.cmem_w(), 1, (v >> i) & 1);
}

static void test_apply() {
  Sizes sz = full_sizes();
  CVec y(sz.ant);
  y[0] = CInt{100, -200};
  y[63] = CInt{-3, 5};

  // Identity on antenna 0 for layer 0, shift 0.
  Record r = blank_record(sz, 0, 16);
  set_coef(sz, r, 0, 0, 1, 0);
  CVec x = apply(sz, r, y);
  CHECK(x[0] == (CInt{100, -200}), "x0 %lld %lld", (long long)x[0].re, (long long)x[0].im);

  // j * y63 on layer 15 with shift 1: (5j)(-3 + 5j)... w = j: x = (-5, -3), then round half up of /2.
  set_coef(sz, r, 15, 63, 0, 1);
  Record r1 = r;
  Header h = header_unpack(sz, r1.words[0]);
  h.shift = 1;
  r1.words[0] = header_pack(sz, h);
  CVec x1 = apply(sz, r1, y);
  CHECK(x1[15] == (CInt{-2, -1}), "x15 %lld %lld", (long long)x1[15].re, (long long)x1[15].im);
  CHECK(x1[0] == (CInt{50, -100}), "x0 shift");

  // Saturation: -2048 * -32768 summed over 64 antennas.
  Record rs = blank_record(sz, 0, 16);
  CVec ys(sz.ant, CInt{-32768, 0});
  for (int a = 0; a < sz.ant; ++a) set_coef(sz, rs, 2, a, -2048, 0);
  CHECK(apply(sz, rs, ys)[2] == (CInt{32767, 0}), "positive saturation");
  for (int a = 0; a < sz.ant; ++a) set_coef(sz, rs, 2, a, 2047, 0);
  CHECK(apply(sz, rs, ys)[2] == (CInt{-32768, 0}), "negative saturation");

  // A coefficient that straddles words 13 and 14 (layer 8, antenna 42, bits 13,296 to 13,319).
  Record rw = blank_record(sz, 0, 16);
  set_coef(sz, rw, 8, 42, -1000, 775);
  CVec yw(sz.ant);
  yw[42] = CInt{2, 0};
  CHECK(apply(sz, rw, yw)[8] == (CInt{-2000, 1550}), "straddling coefficient");

  // Layers at or above the op's count give zero.
  CHECK(apply(sz, r, y, 15)[15] == CInt{}, "layer beyond count");

  // Shift 63 gives zero.
  Header h63 = header_unpack(sz, rs.words[0]);
  h63.shift = 63;
  rs.words[0] = header_pack(sz, h63);
  CHECK(apply(sz, rs, ys)[2] == CInt{}, "shift 63");
}

static void test_header() {
  Sizes sz = full_sizes();
  Header h;
  h.kind = KIND_ZF;
  h.shift = 45;
  h.layers = 16;
  h.floor_hit = true;
  h.vexp = -7;
  h.slot = 0xBEEF;
  h.mu.assign(16, 0);
  h.v.assign(16, 0);
  h.mu[3] = 0x8001;
  h.v[15] = 0xFFFF;
  Bits w = header_pack(sz, h);
  CHECK(w.get(0, 2) == 3 && w.get(8, 6) == 45 && w.get(16, 5) == 16 && w.get(24, 1) == 1, "fields");
  CHECK(w.get(32, 8) == 0xF9 && w.get(48, 16) == 0xBEEF, "vexp slot");
  CHECK(w.get(64 + 96, 16) == 0x8001 && w.get(80 + 480, 16) == 0xFFFF, "layer fields");
  Header back = header_unpack(sz, w);
  CHECK(back.vexp == -7 && back.mu[3] == 0x8001 && back.v[15] == 0xFFFF && back.slot == 0xBEEF, "round trip");
}

// QAM LABELS

static void test_qam() {
  // TS 38.211 5.1.3 to 5.1.6 written out per modulation.
  auto s = [](unsigned label, int i) { return 1.0 - 2.0 * ((label >> i) & 1u); };
  for (unsigned b = 0; b < 4; ++b) {
    CDouble want = CDouble(s(b, 0), s(b, 1)) / std::sqrt(2.0);
    CHECK(std::abs(qam_point(MOD_QPSK, b) - want) < 1e-12, "QPSK %u", b);
  }
  for (unsigned b = 0; b < 16; ++b) {
    CDouble want = CDouble(s(b, 0) * (2 - s(b, 2)), s(b, 1) * (2 - s(b, 3))) / std::sqrt(10.0);
    CHECK(std::abs(qam_point(MOD_QAM16, b) - want) < 1e-12, "16QAM %u", b);
  }
  for (unsigned b = 0; b < 64; ++b) {
    CDouble want = CDouble(s(b, 0) * (4 - s(b, 2) * (2 - s(b, 4))), s(b, 1) * (4 - s(b, 3) * (2 - s(b, 5)))) /
                   std::sqrt(42.0);
    CHECK(std::abs(qam_point(MOD_QAM64, b) - want) < 1e-12, "64QAM %u", b);
  }
  for (unsigned b = 0; b < 256; ++b) {
    CDouble want = CDouble(s(b, 0) * (8 - s(b, 2) * (4 - s(b, 4) * (2 - s(b, 6)))),
                           s(b, 1) * (8 - s(b, 3) * (4 - s(b, 5) * (2 - s(b, 7))))) /
                   std::sqrt(170.0);
    CHECK(std::abs(qam_point(MOD_QAM256, b) - want) < 1e-12, "256QAM %u", b);
  }
  // Unit average energy.
  for (int mod = 0; mod < 4; ++mod) {
    double e = 0;
    int n = 1 << mod_bits(mod);
    for (int b = 0; b < n; ++b) e += std::norm(qam_point(mod, b));
    CHECK(std::fabs(e / n - 1.0) < 1e-12, "energy mod %d", mod);
  }
  // 256-QAM I levels from the nested formula: b4 = 0 on 5, 7, 9, 11 and b6 = 0 on 3, 5, 11, 13.
  for (unsigned b = 0; b < 256; ++b) {
    int level = static_cast<int>(std::lround(std::fabs(qam_point(MOD_QAM256, b).real()) * std::sqrt(170.0)));
    bool b4 = (b >> 4) & 1, b6 = (b >> 6) & 1;
    CHECK((!b4) == (level == 5 || level == 7 || level == 9 || level == 11), "b4 level %d", level);
    CHECK((!b6) == (level == 3 || level == 5 || level == 11 || level == 13), "b6 level %d", level);
  }
}

// DEMAP

static Header demap_header(const Sizes& sz, double mu, double v, int layers) {
  Header h;
  h.layers = layers;
  h.mu.assign(sz.lay, 0);
  h.v.assign(sz.lay, 0);
  // v = V 2^(vexp - 16) with V in [2^15, 2^16).
  int e = static_cast<int>(std::floor(std::log2(v))) + 1;
  h.vexp = e;
  for (int k = 0; k < layers; ++k) {
    h.mu[k] = static_cast<int>(std::lround(mu * 32768.0));
    h.v[k] = static_cast<int>(std::min(65535L, std::lround(v * std::ldexp(1.0, 16 - e))));
  }
  return h;
}

// Piecewise max-log LLR of the detection section in real arithmetic, in LLR units. The gain
// K = 2 mu S / (v sqrt(norm)) is clamped at 65535 / 8 as the section states.
static double ref_llr(double x, double mu, double v, double scale, int mod, int bit) {
  const double norm[4] = {2, 10, 42, 170};
  const double sqn = std::sqrt(norm[mod]);
  double k = std::min(2 * mu * scale / (v * sqn), 65535.0 / 8);
  double t = mu * std::ldexp(1.0, mod) / sqn;
  double l0 = x, l2 = t - std::fabs(l0), l4 = t / 2 - std::fabs(l2), l6 = t / 4 - std::fabs(l4);
  double l[4] = {l0, l2, l4, l6};
  return k * l[bit];
}

static void test_demap() {
  Sizes sz = full_sizes();
  Rng rng(21);
  int worst = 0;
  for (int trial = 0; trial < 4000; ++trial) {
    int mod = trial % 4;
    double mu = 0.3 + 0.69 * rng.uniform();
    double v = std::ldexp(1.0 + rng.uniform(), -(2 + rng.below(14)));
    double scale = (64 + rng.below(512)) / 256.0;
    Header h = demap_header(sz, mu, v, 16);
    CVec x(sz.lay);
    for (int k = 0; k < 16; ++k) {
      x[k].re = rng.below(2 * 20000) - 20000;
      x[k].im = rng.below(2 * 20000) - 20000;
    }
    uint16_t sr = static_cast<uint16_t>(std::lround(scale * 256));
    std::vector<int> llr = demap(sz, h, x, mod, sr);
    int q = mod_bits(mod);
    CHECK(static_cast<int>(llr.size()) == 16 * q, "size");
    double muq = h.mu[0] / 32768.0;
    double vq = h.v[0] * std::ldexp(1.0, h.vexp - 16);
    for (int k = 0; k < 16; ++k)
      for (int b = 0; b < q; ++b) {
        double part = (b & 1) ? x[k].im : x[k].re;
        double want = ref_llr(part / 4096.0, muq, vq, sr / 256.0, mod, b >> 1);
        double clipped = std::max(-32.0, std::min(31.0, std::floor(want + 0.5)));
        int err = std::abs(llr[k * q + b] - static_cast<int>(clipped));
        if (err > worst) worst = err;
        if (err > 1 && worst == err)
          std::printf("note: mod %d mu %g v %g scale %g x %g bit %d got %d want %g\n", mod, muq, vq, sr / 256.0,
                      part / 4096.0, b, llr[k * q + b], want);
      }
  }
  // Gain and threshold are truncated to 16 bits, and each step floors once.
  CHECK(worst <= 1, "demap worst LLR deviation %d", worst);

  // Exact points at high SINR demap to their labels.
  for (int mod = 0; mod < 4; ++mod) {
    Header h = demap_header(sz, 0.9, std::ldexp(1.0, -12), 1);
    int q = mod_bits(mod);
    for (unsigned label = 0; label < (1u << q); ++label) {
      CDouble p = qam_point(mod, label) * 0.9;
      CVec x(sz.lay);
      x[0] = CInt{std::lround(p.real() * 4096), std::lround(p.imag() * 4096)};
      std::vector<int> llr = demap(sz, h, x, mod, 0x100);
      for (int b = 0; b < q; ++b) {
        bool one = (label >> b) & 1;
        CHECK(one ? llr[b] < 0 : llr[b] > 0, "mod %d label %u bit %d llr %d", mod, label, b, llr[b]);
      }
    }
  }

  // Zero gain gives zero LLRs; zero variance is floored, not divided by.
  Header hz = demap_header(sz, 0.5, 0.01, 2);
  hz.mu[0] = 0;
  hz.v[1] = 0;
  CVec x(sz.lay, CInt{3000, -3000});
  std::vector<int> l = demap(sz, hz, x, MOD_QAM16, 0x100);
  for (int b = 0; b < 4; ++b) CHECK(l[b] == 0, "zero gain bit %d", b);
  CHECK(l[4] == 31 && l[5] == -32, "floored variance saturates %d %d", l[4], l[5]);
}

// LLR PACKING

static void test_pack() {
  Sizes sz = full_sizes();
  // Three 16-layer QPSK vectors: 96 LLRs, 576 bits, two beats.
  std::vector<std::vector<int>> v(3, std::vector<int>(32));
  for (int i = 0; i < 96; ++i) v[i / 32][i % 32] = (i % 64) - 32;
  std::vector<Beat> b = pack_llrs(sz, 2, v, ST_OK);
  CHECK(b.size() == 2, "beats %zu", b.size());
  CHECK(!b[0].last && b[0].user == 0 && b[1].last && b[1].user == 0 && b[0].dest == 2, "sideband");
  // LLR 1 is -31 = 0b100001 at bits 6..11.
  CHECK(b[0].data.get(6, 6) == 0x21, "llr1");
  // LLR 85 = 21 - 32 = -11 = 0b110101 straddles: bits 510, 511 then 0..3 of beat 1.
  CHECK(b[0].data.get(510, 2) == 0x1 && b[1].data.get(0, 4) == 0xD, "straddle");
  CHECK(b[1].data.get(64, 448) == 0, "zero padding");

  // 256 LLRs make exactly three beats; a closed packet adds a zero terminating beat.
  std::vector<std::vector<int>> w(8, std::vector<int>(32, -1));
  CHECK(pack_llrs(sz, 0, w, ST_OK).size() == 3, "exact fit OK");
  std::vector<Beat> t = pack_llrs(sz, 1, w, ST_DEADLINE);
  CHECK(t.size() == 4 && t[3].last && t[3].user == ST_DEADLINE && t[3].data == Bits(512), "exact fit term");
  CHECK(t[2].data.get(0, 64) == ~0ull && !t[2].last, "full beat");
  std::vector<Beat> e = pack_llrs(sz, 3, {}, ST_OVERFLOW);
  CHECK(e.size() == 1 && e[0].last && e[0].user == ST_OVERFLOW && e[0].data == Bits(512), "empty packet");

  // Layout size: 128-bit beats.
  Sizes ls = layout_sizes();
  std::vector<std::vector<int>> u(1, std::vector<int>(32, 5));
  std::vector<Beat> lb = pack_llrs(ls, 0, u, ST_OK);
  CHECK(lb.size() == 2 && lb[0].data.width == 128 && lb[1].data.get(64, 64) == 0, "layout beats");

  // Soft reset: a complete packet leaves whole with its status, an open one is cut or discarded.
  std::vector<ResetPacket> open(3);
  open[0].beats = pack_llrs(sz, 1, w, ST_OK);
  open[0].complete = true;
  open[0].presented = 1;
  open[1].beats = pack_llrs(sz, 1, w, ST_OK);
  open[1].presented = 2;
  open[2].beats = pack_llrs(sz, 1, v, ST_OK);
  const ResetOutcome out = ul_soft_reset(sz, 1, open);
  CHECK(out.packets[0] == open[0].beats && out.status[0] == ST_OK, "complete packet whole and OK");
  CHECK(out.packets[1].size() == 3 && out.packets[1][1] == open[1].beats[1] && !out.packets[1][1].last &&
            out.packets[1][2].last && out.packets[1][2].user == ST_RESET && out.packets[1][2].data == Bits(512) &&
            out.packets[1][2].dest == 1 && out.status[1] == ST_RESET,
        "begun packet cut after its presented beats");
  CHECK(out.packets[2].empty() && out.status[2] == ST_RESET, "packet not begun discarded");
  open[0].beats = pack_llrs(sz, 1, w, ST_DEADLINE);
  CHECK(ul_soft_reset(sz, 1, open).status[0] == ST_DEADLINE, "complete packet keeps its own status");
}

// SCHEDULING

static void test_sched() {
  Sizes sz = full_sizes();
  CHECK(completion_entry(0x5A, 2, 1, 3) == 0x8003125Au, "entry %08x", completion_entry(0x5A, 2, 1, 3));
  CHECK(error_entry(4, 1, 0x22, 0x15) == 0x80152241u, "log entry");

  Desc d;
  d.type = JOB_UL;
  d.tag = 0xA5;
  d.slot = 0x81;
  d.sym = 13;
  d.prb0 = 272;
  d.nprb = 273;
  d.mask = 0x9;
  d.layers = 16;
  d.kind = KIND_AUTO;
  d.mod = MOD_QAM256;
  d.iter = 8;
  std::array<uint32_t, 3> w = d.pack();
  CHECK(w[0] == 0x0D81A501u && w[1] == 0x01110110u && w[2] == 0x08321009u, "pack %08x %08x %08x", w[0], w[1],
        w[2]);
  Desc back = Desc::unpack(w[0], w[1], w[2]);
  CHECK(back.pack() == w, "unpack");

  // Figures of the scheduling section.
  TenantCfg cfg;
  cfg.bundle = BUN_4;
  Desc m;
  m.type = JOB_UL;
  m.prb0 = 0;
  m.nprb = 273;
  m.kind = KIND_MMSE;
  // SPAN = max(25 + 6 + 8, 8 + 12) = 39. 68 batches of 48 and one of 12.
  CHECK(span_cycles(sz) == 39, "SPAN %d", span_cycles(sz));
  CHECK(job_cost(sz, m, cfg) == 3303, "MMSE cost %u", job_cost(sz, m, cfg));
  m.kind = KIND_ADMM;
  m.iter = 3;
  // Batches and tile terms, 3 x 12 for every batch (48 / 4 = 12 and 12 / 4 below TILE_RT), plus the
  // drain term of the two largest batches (48 + 48).
  CHECK(job_batch_cost(sz, m, cfg) == 3303 + 69 * 36, "ADMM batch cost %u", job_batch_cost(sz, m, cfg));
  CHECK(job_cost(sz, m, cfg) == 5787 + 96, "ADMM cost %u", job_cost(sz, m, cfg));
  CHECK(2 * job_cost(sz, m, cfg) == 11766 && 2 * job_cost(sz, m, cfg) > 11400, "two ADMM carriers");
  CHECK(job_groups(m, cfg) == 69, "groups");
  CHECK(prefetch_cycles(sz, KIND_MMSE) == 26 && prefetch_cycles(sz, KIND_ADMM) == 32, "P");

  // Batch costs: max(v, 39), plus K max(v / TILES, TILE_RT) for an ADMM record.
  CHECK(batch_cost(sz, KIND_MMSE, 12, 1) == 39 && batch_cost(sz, KIND_ZF, 36, 1) == 39 &&
            batch_cost(sz, KIND_MMSE, 48, 1) == 48,
        "MMSE and ZF batch costs");
  CHECK(batch_cost(sz, KIND_ADMM, 12, 1) == 39 + 12, "ADMM 1 PRB K = 1 %u", batch_cost(sz, KIND_ADMM, 12, 1));
  CHECK(batch_cost(sz, KIND_ADMM, 48, 8) == 48 + 96, "ADMM 4 PRBs K = 8 %u", batch_cost(sz, KIND_ADMM, 48, 8));
  CHECK(batch_cost(sz, KIND_ADMM, 24, 5) == 39 + 60, "ADMM 2 PRBs K = 5 %u", batch_cost(sz, KIND_ADMM, 24, 5));
  CHECK(batch_cost(sz, KIND_ADMM, 24, 8) == 39 + 96 && batch_cost(sz, KIND_ADMM, 36, 8) == 39 + 96,
        "ADMM 2 and 3 PRBs K = 8 hold the iteration time");
  // 90 PRBs on 2-PRB groups at K = 8: 45 batches of 24 vectors and the drain of the last two.
  Desc short_batches = m;
  short_batches.nprb = 90;
  short_batches.iter = 8;
  TenantCfg b2 = cfg;
  b2.bundle = BUN_2;
  CHECK(job_cost(sz, short_batches, b2) == 45 * 135 + 48, "2-PRB groups at K = 8 %u", job_cost(sz, short_batches, b2));
  Desc one = m;
  one.kind = KIND_MMSE;
  one.nprb = 1;
  CHECK(job_cost(sz, one, cfg) == 39, "1-PRB MMSE job %u", job_cost(sz, one, cfg));
  one.type = JOB_DL;
  one.kind = KIND_ZF;
  one.nprb = 3;
  CHECK(job_cost(sz, one, cfg) == 39, "3-PRB DL job %u", job_cost(sz, one, cfg));
  one.type = JOB_UL;

  // AUTO: MMSE plus 3 K B min(G, budget), and a drain of 12 B vectors per ADMM group.
  m.kind = KIND_AUTO;
  cfg.admm_budget = 30;
  CHECK(job_batch_cost(sz, m, cfg) == 3303 + 9 * 4 * 30, "AUTO batch cost %u", job_batch_cost(sz, m, cfg));
  CHECK(job_cost(sz, m, cfg) == 4383 + 48 * 30, "AUTO cost %u", job_cost(sz, m, cfg));
  // 16-PRB bundles: 17 groups of four 48-vector batches and one of 12 vectors, 18 groups. The drain
  // of 192 x 18 vectors is capped at the job's 12 x 273.
  cfg.bundle = BUN_16;
  CHECK(job_cost(sz, m, cfg) == 68 * 48 + 39 + 9 * 16 * 18 + 12 * 273, "AUTO cost B16 %u", job_cost(sz, m, cfg));

  // Reserved share: R_T - max(C_T - 1, X), X = 2 x 48 without ADMM load, 96 + 288 x 4 with it.
  CHECK(uncharged_bound(sz, false) == 96 && uncharged_bound(sz, true) == 1248, "X %u %u",
        uncharged_bound(sz, false), uncharged_bound(sz, true));
  CHECK(reserved_share_floor(sz, 5700, 48, false) == 5700 - 96, "share floor MMSE");
  CHECK(reserved_share_floor(sz, 5700, 144, false) == 5700 - 143, "share floor, large batch");
  CHECK(reserved_share_floor(sz, 5700, 144, true) == 5700 - 1248, "share floor with ADMM load");
  CHECK(reserved_share_floor(sz, 50, 48, false) == 0, "share floor below zero");

  // Turn quanta and ring entries of the microarchitecture's ingress table: 100 + 40 + 40 + 20 MHz
  // get quanta 2, 1, 1 and 1, a window of (2 + 5) x 48 = 336 and 228, 149, 149 and 123 entries;
  // with bursts the window grows by 614 cycles to 468, 245, 245 and 171 entries.
  const std::vector<int> mix = {100, 40, 40, 20};
  std::vector<int> q;
  for (size_t t = 0; t < mix.size(); ++t) q.push_back(quantum(sz, mix, t));
  CHECK(q == std::vector<int>({2, 1, 1, 1}), "quanta %d %d %d %d", q[0], q[1], q[2], q[3]);
  CHECK(turn_wait_bound(sz, q, 1, 0) + 48 == 336, "window %u", turn_wait_bound(sz, q, 1, 0) + 48);
  CHECK(turn_wait_bound(sz, q, 0, 0) == 240, "wait of the fast tenant %u", turn_wait_bound(sz, q, 0, 0));
  CHECK(ring_entries(100, 336) == 228 && ring_entries(40, 336) == 149 && ring_entries(20, 336) == 123, "mix entries");
  CHECK(ring_entries(100, 950) == 468 && ring_entries(40, 950) == 245 && ring_entries(20, 950) == 171, "burst entries");
  // Four 50 MHz tenants: quanta one, 153 entries at 288; two 100 MHz tenants: 171 at 192.
  const std::vector<int> four = {50, 50, 50, 50}, two = {100, 100};
  CHECK(quantum(sz, four, 0) == 1 && ring_entries(50, 288) == 153, "four 50 MHz tenants");
  CHECK(quantum(sz, two, 0) == 1 && ring_entries(100, 192) == 171, "two 100 MHz tenants");
  // Above 200 in all every quantum is one.
  CHECK(quantum(sz, {160, 100}, 0) == 1, "quantum above 200");
  // B_T = 96 + r_T (W_T + TURN) + 48: 100 MHz at W_T = 240 gives 96 + 112.5 + 48.
  CHECK(std::fabs(ring_bound(sz, 100, 240, 0.0) - 256.5) < 1e-9, "ring bound %f", ring_bound(sz, 100, 240, 0.0));

  // Latency bound of a 1-PRB QPSK job at 16 layers, vectors in at cycles 100 to 111: first op within
  // 1 + (96 + 712 + 429 + 1) + 48 = 1,287, 2,304 bits in five beats, last op by 111 + 1,287 + 39 = 1,437,
  // last beat at 1,437 + 25 + 4.
  Desc lat;
  lat.type = JOB_UL;
  lat.prb0 = 0;
  lat.nprb = 1;
  lat.layers = 16;
  lat.kind = KIND_MMSE;
  lat.mod = MOD_QPSK;
  std::vector<uint64_t> arrive;
  for (int k = 0; k < 12; ++k) arrive.push_back(uint64_t(100 + k));
  LatencyAllowance allow;
  allow.wait = first_op_bound(sz, false);
  CHECK(allow.wait == 1287 && allow.pipe == 25, "allowances %u %u", allow.wait, allow.pipe);
  cfg.bundle = BUN_4;
  std::vector<BatchBound> lb = ul_latency_bound(sz, lat, cfg, arrive, allow);
  CHECK(lb.size() == 1 && lb[0].issued == 1437 && lb[0].last_beat == 4 && lb[0].out == 1466, "latency bound %llu %d %llu",
        lb.empty() ? 0ull : (unsigned long long)lb[0].issued, lb.empty() ? -1 : lb[0].last_beat,
        lb.empty() ? 0ull : (unsigned long long)lb[0].out);
  // Two tenants on llr_m: every beat may wait one more cycle, 1,463, 1,465, ..., 1,471.
  allow.beat_cycles = 2;
  lb = ul_latency_bound(sz, lat, cfg, arrive, allow);
  CHECK(!lb.empty() && lb[0].out == 1471, "latency bound, two tenants %llu", lb.empty() ? 0ull : (unsigned long long)lb[0].out);

  // Portions: PRBs 3..12 with 8-PRB groups split as 3..6, 7 | 8..11, 12.
  cfg.bundle = BUN_8;
  Desc p;
  p.prb0 = 3;
  p.nprb = 10;
  std::vector<Batch> bl = job_batch_list(p, cfg);
  CHECK(bl.size() == 4 && bl[0].nvec == 48 && bl[1].nvec == 12 && bl[2].nvec == 48 && bl[3].nvec == 12 &&
            bl[1].group == 0 && bl[2].group == 1 && bl[2].first_vec == 60,
        "portions");
  CHECK(job_cost(sz, p, cfg) == 48 + 39 + 48 + 39, "portion cost");

  // Bank words: MMSE 25 G, ADMM adds 6 G, AUTO adds 6 min(G, budget).
  cfg.bundle = BUN_4;
  cfg.admm_budget = 30;
  Desc e;
  e.type = JOB_EST;
  e.prb0 = 0;
  e.nprb = 273;
  e.kind = KIND_AUTO;
  CHECK(bank_words(sz, e, cfg) == 69 * 25 + 30 * 6, "AUTO bank");
  e.kind = KIND_ADMM;
  CHECK(bank_words(sz, e, cfg) == 69 * 31, "ADMM bank");

  // Validation order and window.
  TenantCfg t;
  t.enabled = true;
  t.kinds = 0x9;    // MMSE and ZF
  t.rsv = 5000;
  t.fbud = 100;
  t.cmem_base = 0;
  t.cmem_limit = 3000;
  HostCfg host;
  AdmitState st;
  st.strobe(true);  // slot 0, symbol 0
  Desc u;
  u.type = JOB_UL;
  u.slot = 0;
  u.sym = 3;
  u.prb0 = 0;
  u.nprb = 273;
  u.layers = 16;
  u.mask = 0xF;
  CHECK(validate_push(sz, u, t, host, st) == VE_NONE, "UL admitted");
  CHECK(validate_push(sz, u, t, host, st) == VE_ADMIT, "UL over reservation");
  Desc u2 = u;
  u2.sym = 4;
  CHECK(validate_push(sz, u2, t, host, st) == VE_NONE, "next interval");
  u2.layers = 17;
  CHECK(validate_push(sz, u2, t, host, st) == VE_LAYERS, "layers");
  u2.layers = 5;
  u2.mask = 0x0;
  CHECK(validate_push(sz, u2, t, host, st) == VE_LAYERS, "mask");
  u2.mask = 0x1;
  u2.layers = 16;
  u2.nprb = 0;
  CHECK(validate_push(sz, u2, t, host, st) == VE_PRB, "PRB count zero");
  u2.nprb = 1;
  u2.kind = KIND_ADMM;
  CHECK(validate_push(sz, u2, t, host, st) == VE_MODE, "kind not allowed");
  u2.kind = KIND_ZF;
  t.kinds = 0xF;
  CHECK(validate_push(sz, u2, t, host, st) == VE_MODE, "ZF on UL");
  u2.kind = KIND_ADMM;
  u2.iter = 0;
  CHECK(validate_push(sz, u2, t, host, st) == VE_ITER, "iter");
  u2.iter = 3;
  u2.slot = 3;
  CHECK(validate_push(sz, u2, t, host, st) == VE_WINDOW, "window");
  Desc dl = u;
  dl.type = JOB_DL;
  dl.kind = KIND_ZF;
  dl.sym = 0;
  CHECK(validate_push(sz, dl, t, host, st) == VE_WINDOW, "DL same symbol");
  dl.type = 3;
  CHECK(validate_push(sz, dl, t, host, st) == VE_TYPE, "type");

  Desc est;
  est.type = JOB_EST;
  est.slot = 0;
  est.prb0 = 0;
  est.nprb = 273;
  est.kind = KIND_MMSE;
  CHECK(validate_push(sz, est, t, host, st) == VE_WINDOW, "EST same slot");
  est.slot = 1;
  CHECK(validate_push(sz, est, t, host, st) == VE_CMEM, "EST bank too big for 1500 words");
  t.cmem_limit = 3450;
  CHECK(validate_push(sz, est, t, host, st) == VE_NONE, "EST fits 1725 words");
  t.fbud = 137;
  CHECK(validate_push(sz, est, t, host, st) == VE_FBUDGET, "filter budget");
  est.slot = 2;
  CHECK(validate_push(sz, est, t, host, st) == VE_NONE, "next slot budget");

  st.queued = 16;
  Desc small = u;
  small.sym = 7;
  small.nprb = 4;
  CHECK(validate_push(sz, small, t, host, st) == VE_QFULL, "queue full");
  st.queued = 0;
  st.unpopped = 16;
  CHECK(validate_push(sz, small, t, host, st) == VE_CQ_ROOM, "cq room");
  st.unpopped = 0;
  st.in_reset = true;
  CHECK(validate_push(sz, small, t, host, st) == VE_DISABLED, "in reset");
  st.in_reset = false;

  // DL is charged to the interval before its symbol.
  Desc d5 = dl;
  d5.type = JOB_DL;
  d5.sym = 5;
  d5.nprb = 273;
  CHECK(validate_push(sz, d5, t, host, st) == VE_ADMIT, "DL charged to symbol 4");

  // Target index: slot 1 symbol 2 from slot 0 symbol 0.
  Desc ti;
  ti.slot = 1;
  ti.sym = 2;
  CHECK(target_index(ti, st) == st.index + 16, "target index");
}

// AUTO budgets of one tenant, keys in admission order.
static void test_auto_budgets() {
  // Queue [V (b* 5), E (own 30)] with bank 0 recorded at 5, then U at its own budget 5
  AutoBudgets a;
  a.admit_est(0, 5);
  CHECK(a.est_claimed(0, 0) == 5, "first EST job claims at its own budget");
  CHECK(a.admit_data(1, 5) == 5, "V takes the bank record");
  CHECK(a.admit_est(2, 30) == 30, "a data job ahead does not cap the EST job");
  CHECK(a.data_budget(5) == 30 && a.data_budget(40) == 40, "b* takes the queued EST job");
  CHECK(a.admit_data(3, 5) == 30, "U takes the effective budget of E");
  a.bound(1);
  CHECK(a.est_budget(2) == 30, "V binding leaves E unchanged");
  CHECK(a.est_claimed(2, 1) == 30 && a.est_of(2) == 30, "E claims at 30");
  CHECK(a.data_of(3) >= a.est_of(2), "U covers the bank it binds");
  CHECK(a.data_budget(0) == 30, "bank 1 record");
  a.bound(3);
  a.est_ended(2);
  CHECK(a.data_budget(0) == 30, "record kept after the EST job ends");
  a.bank_released(1);
  CHECK(a.data_budget(0) == 5, "record dropped with the bank");

  // A data job admitted before the EST job does not count, one after it does
  AutoBudgets r;
  CHECK(r.admit_data(0, 1) == 1, "early job at budget 1");
  CHECK(r.admit_est(1, 4) == 4 && r.est_budget(1) == 4, "EST job behind the early job keeps 4");
  CHECK(r.admit_data(2, 1) == 4, "later job at budget 1 takes b* 4");
  CHECK(r.admit_est(3, 2) == 2, "second EST job at 2");
  CHECK(r.admit_data(4, 0) == 4, "largest queued EST budget");
  CHECK(r.est_budget(3) == 2 && r.est_budget(1) == 4, "both EST jobs at their own budgets");
  r.bound(0);
  r.bound(2);
  CHECK(r.est_claimed(1, 0) == 4, "claim after the later job bound");
  CHECK(r.data_budget(0) == 4, "record of the claim");
  CHECK(r.est_claimed(5, 1) == -1 && r.data_budget(0) == 4, "claim of an EST job of another kind");
  r.reset();
  CHECK(r.data_budget(3) == 3 && r.est_budget(3) == -1, "soft reset");

  // Admission through validate_push: an AUTO UL job pushed after an AUTO EST job at a lower budget
  Sizes sz = full_sizes();
  TenantCfg cfg;
  cfg.enabled = true;
  cfg.kinds = 1u << KIND_AUTO;
  cfg.rsv = 11400;
  cfg.fbud = 100;
  cfg.cmem_base = 0;
  cfg.cmem_limit = 8000;
  cfg.bundle = BUN_4;
  cfg.admm_budget = 1;
  HostCfg host;
  AdmitState st;
  st.slot = 0;
  st.sym = 0;
  Desc ul;
  ul.type = JOB_UL;
  ul.kind = KIND_AUTO;
  ul.slot = 1;
  ul.sym = 0;
  ul.prb0 = 0;
  ul.nprb = 16;
  ul.layers = 4;
  ul.mask = 0xF;
  ul.iter = 3;
  CHECK(validate_push(sz, ul, cfg, host, st) == VE_NONE && st.last_budget == 1, "V at budget 1");
  const uint32_t low = st.charge[target_index(ul, st)];
  Desc est = ul;
  est.type = JOB_EST;
  est.slot = 2;
  cfg.admm_budget = 4;
  CHECK(validate_push(sz, est, cfg, host, st) == VE_NONE && st.last_budget == 4, "E at budget 4 uncapped");
  cfg.admm_budget = 1;
  Desc late = ul;
  late.slot = 2;
  CHECK(validate_push(sz, late, cfg, host, st) == VE_NONE && st.last_budget == 4, "U at budget 1 takes b* 4");
  TenantCfg wide = cfg;
  wide.admm_budget = 4;
  CHECK(st.charge[target_index(late, st)] == job_cost(sz, late, wide) && job_cost(sz, late, wide) > low, "U charged at b* 4");
}

static void test_batches_address() {
  Sizes sz = full_sizes();
  TenantCfg cfg;
  cfg.bundle = BUN_2;
  Desc bank_job;
  bank_job.prb0 = 10;
  bank_job.nprb = 50;
  CHECK(record_addr(sz, 1000, bank_job, cfg, 7) == 1000 + 25 * 2, "record address");
}

// JOB LEVEL

static void test_jobs() {
  for (int size = 0; size < 2; ++size) {
    Sizes sz = size ? layout_sizes() : full_sizes();
    Rng rng(23 + size);
    TenantCfg cfg;
    cfg.bundle = BUN_2;
    cfg.rho = 100;                // 40 dB under the 1,000 LSB channel entries
    cfg.llr_scale = 0x100;
    Desc est;
    est.type = JOB_EST;
    est.prb0 = 2;
    est.nprb = 4;                 // groups 1 and 2
    est.layers = sz.lay;
    est.mask = 0xF;
    std::vector<CMat> hs;
    for (int g = 0; g < 2; ++g) hs.push_back(quantize16(rayleigh(rng, sz.ant, sz.lay), 1000.0));
    Bank bank = est_job(sz, est, cfg, hs);
    CHECK(bank.records.size() == 2 && static_cast<int>(bank.words.size()) == 2 * sz.rec_words(), "size %d bank", size);
    check_record(sz, bank.records[1], hs[1], sz.lay, cfg.rho, std::vector<double>(sz.lay, 0.0), "job record", -40,
                 1e-3, 2e-3, 0.02);

    // PRBs 3 and 4 straddle the two groups; noise-free 256-QAM must come back with its bits.
    Desc ul = est;
    ul.type = JOB_UL;
    ul.tag = 0x3C;
    ul.prb0 = 3;
    ul.nprb = 2;
    ul.mod = MOD_QAM256;
    std::vector<CVec> y;
    std::vector<std::vector<unsigned>> labels;
    for (int v = 0; v < 24; ++v) {
      const CMat& h = hs[v < 12 ? 0 : 1];
      std::vector<unsigned> lab(sz.lay);
      CVec yv(sz.ant);
      for (int l = 0; l < sz.lay; ++l) lab[l] = static_cast<unsigned>(rng.below(256));
      for (int a = 0; a < sz.ant; ++a) {
        CDouble t = 0;
        for (int l = 0; l < sz.lay; ++l)
          t += CDouble(static_cast<double>(h[a * sz.lay + l].re), static_cast<double>(h[a * sz.lay + l].im)) *
               qam_point(MOD_QAM256, lab[l]);
        yv[a] = CInt{saturate(std::llround(t.real()), 16), saturate(std::llround(t.imag()), 16)};
      }
      y.push_back(yv);
      labels.push_back(lab);
    }
    UlResult r = ul_job(sz, ul, cfg, bank, y, 2);
    const int llr_bits = 24 * sz.lay * 8 * 6;
    const size_t beats = static_cast<size_t>((llr_bits + sz.llr_beat_w() - 1) / sz.llr_beat_w());
    CHECK(r.beats.size() == beats && r.beats.back().last && r.beats.back().dest == 2, "size %d beats %zu", size,
          r.beats.size());
    CHECK(r.completion == 0x8000103Cu, "completion %08x", r.completion);
    int wrong = 0;
    for (int v = 0; v < 24; ++v)
      for (int l = 0; l < sz.lay; ++l)
        for (int b = 0; b < 8; ++b) {
          const int llr = r.llrs[v][l * 8 + b];
          const bool one = (labels[v][l] >> b) & 1;
          if (one ? llr >= 0 : llr <= 0) ++wrong;
        }
    CHECK(wrong == 0, "size %d noise-free bits wrong %d", size, wrong);

    // The beats carry the same LLRs in order.
    const Bits& first = r.beats[0].data;
    CHECK(static_cast<int>(first.get_signed(0, 6)) == r.llrs[0][0] && static_cast<int>(first.get_signed(6, 6)) == r.llrs[0][1],
          "size %d first LLRs", size);

    // A closed job keeps only the vectors that reached the packer.
    std::vector<CVec> part(y.begin(), y.begin() + 5);
    UlResult c = ul_job(sz, ul, cfg, bank, part, 2, ST_DEADLINE);
    CHECK(c.llrs.size() == 5 && c.beats.back().user == ST_DEADLINE && (c.completion >> 8 & 0xF) == ST_DEADLINE,
          "size %d closed job", size);
  }
}

// BANK STATE

static void test_banks() {
  TenantCfg cfg;
  cfg.cmem_base = 100;
  cfg.cmem_limit = 201;
  CHECK(BankTable::bank_base(cfg, 0) == 100 && BankTable::bank_base(cfg, 1) == 150, "bank bases");

  BankTable t;
  Desc est;
  est.type = JOB_EST;
  est.kind = KIND_MMSE;
  est.layers = 8;
  est.mask = 0x3;
  est.prb0 = 4;
  est.nprb = 20;
  CHECK(t.bind(10) == -1, "bind with no bank");
  CHECK(t.claim(10, est, BUN_4) == 0, "both empty claims bank 0");
  CHECK(t.claim(11, est, BUN_4) == 1, "building bank 0 leaves bank 1");
  CHECK(t.claim(12, est, BUN_4) == -1, "both building");
  t.ready(0);
  t.ready(1);
  CHECK(t.bind(10) == 0, "slot 10 binds tag 10");
  CHECK(t.bind(11) == 1 && t.bind(200) == -1, "newest at or before the slot");
  CHECK(t.bind(9) == -1, "slot before both tags");
  CHECK(t.claim(12, est, BUN_4) == -1, "both referenced");
  t.release(0);
  CHECK(t.claim(12, est, BUN_4) == 0, "released bank 0 claimed");
  t.cancel(0);
  CHECK(t.bank[0].state == BankTable::EMPTY && t.bank[1].refs == 1, "cancel");
  t.release(1);
  t.release(1);
  CHECK(t.bank[1].refs == 0, "release stops at zero");
  CHECK(t.claim(13, est, BUN_4) == 0, "one empty and one ready: the empty one");

  // Tags 128 apart: the bank named last is the newer.
  BankTable u;
  u.claim(0, est, BUN_4);
  u.claim(128, est, BUN_4);
  u.ready(1);
  u.ready(0);
  CHECK(u.newer() == 0, "last decides at distance 128");

  Desc job;
  job.type = JOB_UL;
  job.kind = KIND_MMSE;
  job.layers = 8;
  job.mask = 0x3;
  job.prb0 = 8;
  job.nprb = 16;
  CHECK(bind_status(job, BUN_4, nullptr) == ST_NOT_READY, "no bank");
  CHECK(bind_status(job, BUN_4, &t.bank[1]) == ST_OK, "matching bank");
  job.nprb = 17;
  CHECK(bind_status(job, BUN_4, &t.bank[1]) == ST_MALFORMED, "range past the bank");
  job.nprb = 16;
  CHECK(bind_status(job, BUN_8, &t.bank[1]) == ST_MALFORMED, "bundle differs");
  job.layers = 7;
  CHECK(bind_status(job, BUN_4, &t.bank[1]) == ST_MALFORMED, "layers differ");
}

// DOUBLE PATH

static void test_double() {
  Sizes sz = full_sizes();
  Rng rng(8);
  DMat h = rayleigh(rng, sz.ant, sz.lay);
  DoubleFilter f = mmse_double(sz, h, 0xF, 16, 0.0);
  double worst = 0;
  for (int k = 0; k < 16; ++k)
    for (int j = 0; j < 16; ++j) {
      CDouble s = 0;
      for (int a = 0; a < sz.ant; ++a) s += f.w[k * sz.ant + a] * h[a * sz.lay + j];
      worst = std::max(worst, std::abs(s - (k == j ? 1.0 : 0.0)));
    }
  CHECK(worst < 1e-9, "zero-forcing limit %g", worst);

  // MMSE gain is 1 - rho [A^-1]_kk.
  DoubleFilter g = mmse_double(sz, h, 0xF, 16, 0.5);
  for (int k = 0; k < 16; ++k)
    CHECK(std::fabs(g.gain[k] - (1.0 - 0.5 * g.ainv_diag[k])) < 1e-9, "gain %d", k);

  DMat p = rzf_double(sz, h, 0x3, 4, 0.1, 2.0);
  double frob = 0;
  for (int a = 0; a < sz.ant; ++a)
    for (int k = 0; k < sz.lay; ++k) {
      frob += std::norm(p[a * sz.lay + k]);
      if (a >= 32 || k >= 4) CHECK(p[a * sz.lay + k] == 0.0, "masked precoder entry");
    }
  CHECK(std::fabs(frob - 2.0) < 1e-9, "precoder power %g", frob);
}

static void test_admm_double() {
  Sizes sz = full_sizes();
  Rng rng(21);
  const int layers = 12;
  const unsigned mask = 0xB;
  const double rho = 0.3;
  DMat h = rayleigh(rng, sz.ant, sz.lay);
  AdmmDoubleFilter f = admm_filter_double(sz, h, mask, layers, rho);
  DoubleFilter m = mmse_double(sz, h, mask, layers, rho);

  CHECK(std::fabs(box_radius(MOD_QPSK) - std::sqrt(0.5)) < 1e-12, "QPSK box");
  CHECK(std::fabs(box_radius(MOD_QAM64) - 7.0 / std::sqrt(42.0)) < 1e-12, "64-QAM box");
  CHECK(std::fabs(box_radius(MOD_QAM256) - 15.0 / std::sqrt(170.0)) < 1e-12, "256-QAM box");

  double first = 0, inside = 0, mmse_err = 0, admm_err = 0;
  for (int v = 0; v < 50; ++v) {
    DVec s(sz.lay, 0.0);
    for (int l = 0; l < layers; ++l) s[l] = qam_point(MOD_QAM16, rng.below(16));
    DVec y = noise(rng, sz.ant, v < 25 ? rho : 0.0);
    for (int a = 0; a < sz.ant; ++a)
      for (int l = 0; l < layers; ++l) y[a] += h[a * sz.lay + l] * s[l];

    // First iteration is the MMSE estimate before any clip.
    AdmmDoubleResult r = admm_double(sz, f, y, MOD_QAM16, 20, 1.0);
    DVec xm = apply_double(sz, m.w, y, layers);
    for (int l = 0; l < layers; ++l) first = std::max(first, std::abs(r.x[0][l] - xm[l]));

    // Every output is inside the box, and without noise the iterations approach the sent symbols.
    const double alpha = box_radius(MOD_QAM16);
    for (int l = 0; l < sz.lay; ++l)
      inside = std::max({inside, std::fabs(r.out[l].real()) - alpha, std::fabs(r.out[l].imag()) - alpha});
    if (v >= 25)
      for (int l = 0; l < layers; ++l) {
        mmse_err += std::norm(box_clip(xm[l], alpha) - s[l]);
        admm_err += std::norm(r.out[l] - s[l]);
      }
    for (int l = layers; l < sz.lay; ++l) CHECK(r.out[l] == 0.0, "inactive layer %d", l);
  }
  CHECK(first < 1e-9, "first ADMM iteration against MMSE %g", first);
  CHECK(inside <= 0.0, "ADMM output outside the box by %g", inside);
  CHECK(admm_err < 0.1 * mmse_err, "noise-free ADMM error %g against clipped MMSE %g", admm_err, mmse_err);

  // Demapper parameters: unit gain and SINR 1 / (rho g_k).
  DoubleFilter d = admm_demap_filter(sz, f);
  for (int k = 0; k < layers; ++k)
    CHECK(d.gain[k] == 1.0 && std::fabs(d.sinr[k] * rho * m.ainv_diag[k] - 1.0) < 1e-9, "ADMM SINR %d", k);

  // ZF limit: H^T P is a multiple of the identity, and the output power is P for unit symbols.
  const double power = 3.0;
  DMat p = rzf_double(sz, h, mask, layers, zf_alpha(layers, 1e-9, power), power);
  CHECK(std::fabs(zf_alpha(16, 0.5, 4.0) - 2.0) < 1e-15, "alpha");
  double off = 0, diag = 0;
  for (int k = 0; k < layers; ++k)
    for (int j = 0; j < layers; ++j) {
      CDouble t = 0.0;
      for (int a = 0; a < sz.ant; ++a) t += h[a * sz.lay + k] * p[a * sz.lay + j];
      if (k == j)
        diag += t.real() / layers;
      else
        off = std::max(off, std::abs(t));
    }
  CHECK(off < 1e-6 * diag, "ZF crosstalk %g against gain %g", off, diag);
  double out_power = 0;
  const int trials = 2000;
  for (int t = 0; t < trials; ++t) {
    DVec s(sz.lay, 0.0);
    for (int l = 0; l < layers; ++l) s[l] = qam_point(MOD_QPSK, rng.below(4));
    for (const CDouble& e : precode_double(sz, p, s, layers)) out_power += std::norm(e) / trials;
  }
  CHECK(std::fabs(out_power / power - 1.0) < 0.05, "precoded power %g against %g", out_power, power);
}

static void test_sizes() {
  Sizes l = layout_sizes();
  CHECK(l.rec_words() == 4 && l.cmem_w() == 256 && l.llr_beat_w() == 128 && l.lane_ant() == 2, "layout");
  Sizes f = full_sizes();
  CHECK(f.rec_words() == 25 && f.cmem_w() == 1024 && f.cmem_depth() == 8192 && side_words(f) == 6, "full");
  // Layout build: REC_WORDS 4, P_M 5, P_A 5 + ceil(12 / 8), SPAN 14.
  CHECK(prefetch_cycles(l, KIND_MMSE) == 5 && prefetch_cycles(l, KIND_ADMM) == 7 && span_cycles(l) == 14,
        "layout scheduling constants");
  TenantCfg cfg;
  cfg.bundle = BUN_4;
  Desc d;
  d.prb0 = 0;
  d.nprb = 1;
  d.kind = KIND_ADMM;
  d.iter = 2;
  // SPAN = max(4 + 2 + 8, 2 + 12) = 14, so a 12-vector batch costs 14.
  CHECK(span_cycles(l) == 14, "layout SPAN %d", span_cycles(l));
  // A tile op carries two vectors here, so a 12-vector batch at K = 2 issues 2 x 6 tile ops but holds
  // 2 x TILE_RT cycles, and its drain at the end of the job adds 12.
  CHECK(job_cost(l, d, cfg) == 14 + 2 * 12 + 12, "layout ADMM cost %u", job_cost(l, d, cfg));
  CHECK(batch_cost(l, KIND_ADMM, 24, 8) == 24 + 96 && batch_cost(l, KIND_ADMM, 36, 8) == 36 + 144,
        "layout ADMM 2 and 3 PRBs K = 8");
  CHECK(batch_cost(l, KIND_ADMM, 48, 8) == 48 + 192, "layout ADMM 4 PRBs K = 8 %u", batch_cost(l, KIND_ADMM, 48, 8));
  d.kind = KIND_MMSE;
  CHECK(job_cost(l, d, cfg) == 14, "layout MMSE cost");
  d.nprb = 4;
  CHECK(job_cost(l, d, cfg) == 48, "layout MMSE 4 PRBs");
  CHECK(uncharged_bound(l, false) == 96 && uncharged_bound(l, true) == 96 + 3 * 192 * 4, "layout X");
  // The arbitration table's four-tenant row at 8 antennas and 4 layers (3,061) plus one strobe.
  CHECK(reserved_wait_bound(l, true) == 3061 + 1, "layout W %u", reserved_wait_bound(l, true));
  // A whole ADMM carrier at K = 3 beside an MMSE carrier costs 3,278 + 8,306 cycles, above a symbol.
  d.nprb = 273;
  const uint32_t mmse = job_cost(l, d, cfg);
  d.kind = KIND_ADMM;
  d.iter = 3;
  const uint32_t admm = job_cost(l, d, cfg);
  CHECK(mmse == 3278 && admm == 3278 + 68 * 3 * 24 + 3 * 12 + 96, "layout carriers %u %u", mmse, admm);
  CHECK(mmse + admm == 11584, "layout ADMM and MMSE carriers %u", mmse + admm);
}

int main(int argc, char** argv) {
  // The ring simulation runs as a test of its own.
  if (argc > 1 && std::string(argv[1]) == "ring") {
    test_drain_ring_simulation();
    if (g_failures == 0) {
      std::printf("PASS model ring simulation, %d checks\n", g_checks);
      return 0;
    }
    std::printf("FAIL model ring simulation, %d of %d checks failed\n", g_failures, g_checks);
    return 1;
  }
  // The lone ADMM tenant table prints the smallest symbol length of the scheduling section.
  if (argc > 1 && std::string(argv[1]) == "lone") {
    lone_admm_table();
    std::printf("%s lone tenant table, %d checks\n", g_failures == 0 ? "PASS" : "FAIL", g_checks);
    return g_failures == 0 ? 0 : 1;
  }
  test_sizes();
  test_recip();
  test_rsqrt();
  test_gram();
  test_ldl_identity();
  test_ldl_random();
  test_ldl_floor();
  test_header();
  test_filt();
  test_apply();
  test_qam();
  test_demap();
  test_pack();
  test_sched();
  test_auto_budgets();
  test_batches_address();
  test_jobs();
  test_banks();
  test_double();
  test_admm_double();
  test_admm_record();
  test_tile_op();
  test_admm_iterations();
  test_admm_jobs();
  test_auto();
  test_zf();
  test_dl_apply();
  test_dlout();
  test_job_settings();
  test_ring_need();
  test_host_check();
  test_host_egress_busy();
  test_arbiter_traces();
  test_arbiter_random();
  test_reserved_share();
  test_wait_bound();
  test_ring_bound();
  test_wait_simulation();
  test_ring_simulation();
  test_drain_term();
  test_drain_requirement();
  test_drain_bounds();
  test_drain_ring();
  test_drain_simulation();
  test_tile_shadow_sets();
  if (g_failures == 0) {
    std::printf("PASS model self-test, %d checks\n", g_checks);
    return 0;
  }
  std::printf("FAIL model self-test, %d of %d checks failed\n", g_failures, g_checks);
  return 1;
}

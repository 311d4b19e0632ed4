#include <algorithm>
#include <cmath>
#include <cstdio>

#include "check.h"
#include "mtr_model.h"

using namespace mtr;

static DMat to_double(const CMat& m) {
  DMat d(m.size());
  for (size_t i = 0; i < m.size(); ++i) d[i] = CDouble(static_cast<double>(m[i].re), static_cast<double>(m[i].im));
  return d;
}

static CDouble cd(const CInt& v) { return CDouble(static_cast<double>(v.re), static_cast<double>(v.im)); }

// Gauss-Jordan inverse of an n x n matrix.
static DMat invert(DMat a, int n) {
  DMat inv(static_cast<size_t>(n) * n, 0.0);
  for (int i = 0; i < n; ++i) inv[i * n + i] = 1.0;
  for (int c = 0; c < n; ++c) {
    int p = c;
    for (int r = c + 1; r < n; ++r)
      if (std::abs(a[r * n + c]) > std::abs(a[p * n + c])) p = r;
    for (int k = 0; k < n; ++k) {
      std::swap(a[p * n + k], a[c * n + k]);
      std::swap(inv[p * n + k], inv[c * n + k]);
    }
    const CDouble d = 1.0 / a[c * n + c];
    for (int k = 0; k < n; ++k) {
      a[c * n + k] *= d;
      inv[c * n + k] *= d;
    }
    for (int r = 0; r < n; ++r)
      if (r != c) {
        const CDouble f = a[r * n + c];
        for (int k = 0; k < n; ++k) {
          a[r * n + k] -= f * a[c * n + k];
          inv[r * n + k] -= f * inv[c * n + k];
        }
      }
  }
  return inv;
}

// (H^H H + rho I)^-1 over the first L layers of an integer H, in LSB^-2 of H.
static DMat gram_inverse(const Sizes& sz, const CMat& h, int layers, double rho) {
  DMat a(static_cast<size_t>(layers) * layers);
  for (int i = 0; i < layers; ++i)
    for (int j = 0; j < layers; ++j) {
      CDouble s = 0;
      for (int r = 0; r < sz.ant; ++r) s += std::conj(cd(h[r * sz.lay + i])) * cd(h[r * sz.lay + j]);
      a[i * layers + j] = s + (i == j ? rho : 0.0);
    }
  return invert(a, layers);
}

// Random masked group with rho at an SNR of 5 to 30 dB per layer.
struct Group {
  CMat h;
  unsigned mask = 0xF;
  int layers = 16;
  uint32_t rho = 0;
  GramOut g;
  LdlOut l;
  double rho_eff = 0;             // N(rho) back in LSB^2 of y
};

static Group random_group(const Sizes& sz, Rng& rng, int layers, unsigned mask, double snr_db) {
  Group gr;
  gr.layers = layers;
  gr.mask = mask;
  gr.h = mask_h(sz, quantize16(rayleigh(rng, sz.ant, sz.lay), 500.0 + 3000.0 * rng.uniform()), mask, layers);
  double gavg = 0;
  for (int a = 0; a < sz.ant; ++a) gavg += std::norm(cd(gr.h[a * sz.lay]));
  gr.rho = static_cast<uint32_t>(gavg / std::pow(10.0, snr_db / 10.0));
  gr.g = gram(sz, gr.h, mask, layers, gr.rho, 0);
  gr.l = ldl(sz, gr.g, layers);
  gr.rho_eff = std::ldexp(static_cast<double>(gr.g.nrho), gr.g.exp - 22);
  return gr;
}

static Record admm_group_record(const Sizes& sz, const Group& gr, int side_addr) {
  FiltParams p;
  p.kind = KIND_ADMM;
  p.layers = gr.layers;
  p.mask = gr.mask;
  p.rho = gr.rho;
  p.side_addr = side_addr;
  return filt(sz, gr.l, gr.h, p);
}

// Received vector y = H s + n for random symbols of a modulation, 16-bit.
static CVec receive(const Sizes& sz, Rng& rng, const CMat& h, int layers, int mod, double noise_var, DVec* s_out) {
  DVec s(sz.lay, 0.0);
  for (int l = 0; l < layers; ++l) s[l] = qam_point(mod, rng.below(1 << mod_bits(mod)));
  const DVec n = noise(rng, sz.ant, noise_var);
  CVec y(sz.ant);
  for (int a = 0; a < sz.ant; ++a) {
    CDouble t = n[a];
    for (int l = 0; l < layers; ++l) t += cd(h[a * sz.lay + l]) * s[l];
    y[a] = CInt{saturate(std::llround(t.real()), 16), saturate(std::llround(t.imag()), 16)};
  }
  if (s_out) *s_out = s;
  return y;
}

// ADMM RECORD

void test_admm_record() {
  Sizes sz = full_sizes();
  Rng rng(41);
  double worst_mf = -1e9, worst_tile = -1e9, worst_sinr = 0;
  for (int trial = 0; trial < 12; ++trial) {
    const int layers = trial < 6 ? 16 : 1 + rng.below(16);
    const unsigned mask = trial < 6 ? 0xF : 0x3;
    const Group gr = random_group(sz, rng, std::min(layers, trial < 6 ? 16 : 32), mask, 5 + rng.below(25));
    const Record rec = admm_group_record(sz, gr, 1234 + trial);
    const Header hd = header_unpack(sz, rec.words[0]);
    const int n = sz.lay;

    // Header
    CHECK(hd.kind == KIND_ADMM && hd.layers == gr.layers && hd.slot == 1234 + trial && hd.beta == gr.l.nrho,
          "ADMM header fields");
    CHECK(!hd.floor_hit && rec.side.size() == static_cast<size_t>(side_words(sz)), "ADMM side slot size");
    for (int k = 0; k < n; ++k)
      CHECK(hd.mu[k] == (k < gr.layers ? 32768 : 0) && (k < gr.layers || hd.v[k] == 0), "ADMM mu and v %d", k);

    // Matched filter: w 2^-(shift + 12) is conj(H) 2^-E.
    const CMat c = record_coefs(sz, rec);
    double err = 0, sig = 0;
    for (int k = 0; k < n; ++k)
      for (int a = 0; a < sz.ant; ++a) {
        const CDouble got = cd(c[k * sz.ant + a]) * std::ldexp(1.0, -(hd.shift + 12));
        const CDouble want = k < gr.layers ? std::conj(cd(gr.h[a * n + k])) * std::ldexp(1.0, -gr.g.exp) : 0.0;
        err += std::norm(got - want);
        sig += std::norm(want);
      }
    worst_mf = std::max(worst_mf, 10 * std::log10(err / sig));

    // Tile set: a 2^-tshift is (G + rho I)^-1 2^E, Hermitian with the clamp.
    const TileSet t = tile_set(sz, rec);
    CHECK(t.tshift == hd.tshift, "tile shift from the header");
    const DMat b = gram_inverse(sz, gr.h, gr.layers, gr.rho_eff);
    err = sig = 0;
    int mantissa_max = 0;
    for (int i = 0; i < n; ++i)
      for (int j = 0; j < n; ++j) {
        const CDouble got = cd(t.a[i * n + j]) * std::ldexp(1.0, -t.tshift);
        const CDouble want = i < gr.layers && j < gr.layers ? b[i * gr.layers + j] * std::ldexp(1.0, gr.g.exp) : 0.0;
        err += std::norm(got - want);
        sig += std::norm(want);
        mantissa_max = std::max<int>({mantissa_max, static_cast<int>(std::abs(t.a[i * n + j].re)),
                                      static_cast<int>(std::abs(t.a[i * n + j].im))});
        const CInt& m = t.a[j * n + i];
        if (i > j)
          CHECK(t.a[i * n + j].re == m.re && t.a[i * n + j].im == std::min<int64_t>(-m.im, 2047), "mirror %d %d", i, j);
      }
    worst_tile = std::max(worst_tile, 10 * std::log10(err / sig));
    CHECK(t.tshift == 63 || (mantissa_max >= 1024 && mantissa_max <= 2047), "tile mantissa range %d", mantissa_max);

    // SINR 1 / (rho [A^-1]_kk) from mu = 1 and v, and the demapper gain 2 S / v at S = 2.0.
    const std::vector<DemapLayer> dp = demap_params(sz, hd, 0x200);
    for (int k = 0; k < gr.layers; ++k) {
      const double v = hd.v[k] * std::ldexp(1.0, hd.vexp - 16);
      const double want = gr.rho_eff * b[k * gr.layers + k].real();
      worst_sinr = std::max(worst_sinr, std::fabs(10 * std::log10(v / want)));
      const double gain = std::ldexp(static_cast<double>(dp[k].mg), dp[k].ge);
      CHECK(std::fabs(gain * v / 4.0 - 1.0) < 1e-3 || v < std::ldexp(1.0, -20), "ADMM demapper gain %d %g", k,
            gain * v / 4.0);
    }
  }
  CHECK(worst_mf < -55, "matched filter coefficient error %.1f dB", worst_mf);
  CHECK(worst_tile < -50, "tile coefficient error %.1f dB", worst_tile);
  CHECK(worst_sinr < 0.01, "ADMM header SINR off by %.4f dB", worst_sinr);

  // Side words: entry n at bits [24n +: 24] across the words, read back unchanged.
  TileSet t;
  t.tshift = 9;
  t.a.assign(static_cast<size_t>(sz.lay) * sz.lay, CInt{});
  for (auto& e : t.a) e = CInt{rng.below(4096) - 2048, rng.below(4096) - 2048};
  t.a[1] = CInt{-2048, 2047};
  const std::vector<Bits> words = tile_words(sz, t);
  CHECK(words.size() == 6 && words[0].get(24, 12) == 0x800 && words[0].get(36, 12) == 0x7FF, "entry 1 placement");
  // Entry 42 straddles words 0 and 1 (bits 1008 to 1031).
  const uint64_t e42 = (static_cast<uint64_t>(t.a[42].re) & 0xFFF) | ((static_cast<uint64_t>(t.a[42].im) & 0xFFF) << 12);
  CHECK(words[0].get(1008, 16) == (e42 & 0xFFFF) && words[1].get(0, 8) == (e42 >> 16), "straddling entry");
  const TileSet back = tile_set(sz, words, 9);
  CHECK(back.a == t.a && back.tshift == 9, "side words round trip");

  // Layout build: 4 x 4 in ceil(12 / 8) = 2 words of 256 bits.
  Sizes ls = layout_sizes();
  Rng r2(3);
  const Group lg = random_group(ls, r2, 4, 0xF, 15);
  const Record lrec = admm_group_record(ls, lg, 77);
  CHECK(lrec.side.size() == 2 && lrec.side[1].get(128, 128) == 0 && tiles(ls) == 2, "layout side slot");

  // Layout build end to end: x_1 against the MMSE record, outputs in the box.
  FiltParams mp;
  mp.layers = 4;
  mp.mask = 0xF;
  const Record lmmse = filt(ls, lg.l, lg.h, mp);
  double err = 0, sig = 0;
  bool inside = true;
  for (int v = 0; v < 200; ++v) {
    const CVec y = receive(ls, r2, lg.h, 4, MOD_QAM16, lg.rho, nullptr);
    const AdmmTrace tr = admm_iterate(ls, tile_set(ls, lrec), apply(ls, lrec, y, 4), lg.l.nrho, MOD_QAM16, 5);
    const CVec xm = apply(ls, lmmse, y, 4);
    for (int k = 0; k < 4; ++k) {
      err += std::norm(cd(tr.x[0][k]) - cd(xm[k]));
      sig += std::norm(cd(xm[k]));
      inside = inside && std::llabs(tr.out[k].re) <= 3886 && std::llabs(tr.out[k].im) <= 3886;
    }
  }
  CHECK(10 * std::log10(err / sig) < -40 && inside, "layout ADMM, first iteration %.1f dB", 10 * std::log10(err / sig));
}

// TILE OP

void test_tile_op() {
  Sizes sz = full_sizes();
  const int n = sz.lay;
  Rng rng(5);
  TileSet t;
  t.a.assign(static_cast<size_t>(n) * n, CInt{});

  // Identity at tshift 11 passes u unchanged.
  for (int i = 0; i < n; ++i) t.a[i * n + i] = CInt{2048, 0};
  t.tshift = 11;
  CVec u(n);
  for (auto& e : u) e = CInt{rng.below(65536) - 32768, rng.below(65536) - 32768};
  CHECK(tile_apply(sz, t, u) == u, "identity tile");

  // Half: round half up, -1.5 goes to -1.
  for (int i = 0; i < n; ++i) t.a[i * n + i] = CInt{1, 0};
  t.tshift = 1;
  u.assign(n, CInt{});
  u[0] = CInt{3, -3};
  u[1] = CInt{-1, 1};
  CVec x = tile_apply(sz, t, u);
  CHECK(x[0] == (CInt{2, -1}) && x[1] == (CInt{0, 1}), "tile rounding %lld %lld", (long long)x[0].re, (long long)x[0].im);

  // Complex product and saturation.
  t.a.assign(static_cast<size_t>(n) * n, CInt{});
  t.a[0 * n + 1] = CInt{0, 1};   // j
  t.tshift = 0;
  u[1] = CInt{5, 7};
  x = tile_apply(sz, t, u);
  CHECK(x[0] == (CInt{-7, 5}), "j times u");
  for (auto& e : t.a) e = CInt{2047, 2047};
  u.assign(n, CInt{32767, 32767});
  x = tile_apply(sz, t, u);
  CHECK(x[3] == (CInt{0, 32767}), "tile saturation");
  u.assign(n, CInt{32767, -32768});
  x = tile_apply(sz, t, u);
  // (2047 + 2047j)(32767 - 32768j) = 2047 x 65535 - 2047j per term
  CHECK(x[3] == (CInt{32767, -16 * 2047}), "tile saturation, mixed signs %lld %lld", (long long)x[3].re, (long long)x[3].im);
  t.tshift = 40;
  CHECK(tile_apply(sz, t, u)[0] == (CInt{0, 0}), "tile shift 40");

  // Tile op: unused lanes carry zero, vector t in bits [t LVEC_W +: LVEC_W].
  for (int i = 0; i < n; ++i) t.a[i * n + i] = CInt{2048, 0};
  for (int i = 0; i < n; ++i)
    for (int j = 0; j < n; ++j)
      if (i != j) t.a[i * n + j] = CInt{};
  t.tshift = 11;
  std::vector<CVec> us(3, CVec(n));
  for (auto& v : us)
    for (auto& e : v) e = CInt{rng.below(2000) - 1000, rng.below(2000) - 1000};
  const std::vector<CVec> xs = tile_op(sz, t, us);
  CHECK(xs.size() == 4 && xs[2] == us[2] && xs[3] == CVec(n), "tile op lanes");
  const Bits bits = tile_vector_bits(sz, xs);
  CHECK(bits.width == 4 * 512 && unpack_cvec16(Bits(bits), 64)[2 * 16 + 5] == us[2][5], "tile op bit layout");
}

// ITERATIONS

void test_admm_iterations() {
  Sizes sz = full_sizes();
  const int n = sz.lay;
  for (int mod = 0; mod < 4; ++mod)
    CHECK(admm_box(mod) == std::llround(4096.0 * box_radius(mod)), "box %d is %lld", mod, (long long)admm_box(mod));

  // Known answer on an identity tile with beta = 1.0: 4000 against the QPSK box 2896.
  TileSet id;
  id.a.assign(static_cast<size_t>(n) * n, CInt{});
  for (int i = 0; i < n; ++i) id.a[i * n + i] = CInt{2048, 0};
  id.tshift = 11;
  CVec m(n);
  m[0] = CInt{4000, -100};
  AdmmTrace tr = admm_iterate(sz, id, m, int64_t(1) << 22, MOD_QPSK, 3);
  CHECK(tr.u.size() == 3 && tr.lambda.size() == 2, "trace length");
  CHECK(tr.u[0][0] == (CInt{4000, -100}) && tr.lambda[0][0] == (CInt{1104, 0}) && tr.d[0][0] == (CInt{1792, -100}),
        "iteration 1");
  CHECK(tr.u[1][0] == (CInt{5792, -200}) && tr.lambda[1][0] == (CInt{4000, 0}) && tr.d[1][0] == (CInt{-1104, -200}),
        "iteration 2 u %lld lambda %lld", (long long)tr.u[1][0].re, (long long)tr.lambda[1][0].re);
  CHECK(tr.u[2][0] == (CInt{2896, -300}) && tr.out[0] == (CInt{2896, -300}), "iteration 3");

  // Penalty rounding, beta = 0.5: w = 2899, z = 2896, lambda 3, d 2893 and 0.5 x 2893 = 1446.5 -> 1447,
  // while the Q part gives -1446.5 -> -1446.
  tr = admm_iterate(sz, id, CVec(n, CInt{2899, -2899}), int64_t(1) << 21, MOD_QPSK, 2);
  CHECK(tr.u[1][0] == (CInt{2899 + 1447, -2899 - 1446}), "penalty rounding %lld %lld", (long long)tr.u[1][0].re,
        (long long)tr.u[1][0].im);

  // u saturates to 16 bits: d_1 = 2 B - 30000 = -20576 and beta just under 4.
  const CVec big(n, CInt{30000, -30000});
  tr = admm_iterate(sz, id, big, (int64_t(1) << 24) - 1, MOD_QAM256, 4);
  CHECK(tr.u[1][0] == (CInt{-32768, 32767}), "u saturation %lld %lld", (long long)tr.u[1][0].re,
        (long long)tr.u[1][0].im);

  // Random channels: first iteration is the MMSE estimate, every output inside the box, close to double ADMM.
  Rng rng(77);
  double first_err = 0, first_sig = 0, admm_err = 0, admm_sig = 0;
  bool inside = true, upper_zero = true;
  for (int trial = 0; trial < 20; ++trial) {
    const int layers = trial < 10 ? 16 : 1 + rng.below(16);
    const int mod = rng.below(4);
    const Group gr = random_group(sz, rng, layers, 0xF, 12 + rng.below(18));
    const Record rec = admm_group_record(sz, gr, 0);
    FiltParams p;
    p.layers = layers;
    p.mask = gr.mask;
    p.rho = gr.rho;
    const Record mmse = filt(sz, gr.l, gr.h, p);
    const Header hd = header_unpack(sz, rec.words[0]);
    const TileSet t = tile_set(sz, rec);
    const AdmmDoubleFilter ad = admm_filter_double(sz, to_double(gr.h), gr.mask, layers, gr.rho_eff);
    for (int v = 0; v < 20; ++v) {
      const int iterations = 1 + rng.below(8);
      const CVec y = receive(sz, rng, gr.h, layers, mod, v < 15 ? gr.rho : 20.0 * gr.rho, nullptr);
      const CVec mf = apply(sz, rec, y, layers);
      const AdmmTrace r = admm_iterate(sz, t, mf, hd.beta, mod, iterations);
      const CVec xm = apply(sz, mmse, y, layers);
      DVec yd(sz.ant);
      for (int a = 0; a < sz.ant; ++a) yd[a] = cd(y[a]);
      const AdmmDoubleResult dr = admm_double(sz, ad, yd, mod, iterations, 1.0);
      for (int k = 0; k < n; ++k) {
        if (k < layers) {
          first_err += std::norm(cd(r.x[0][k]) - cd(xm[k]));
          first_sig += std::norm(cd(xm[k]));
          admm_err += std::norm(cd(r.out[k]) / 4096.0 - dr.out[k]);
          admm_sig += std::norm(dr.out[k]);
        } else {
          upper_zero = upper_zero && r.out[k] == CInt{} && r.x[0][k] == CInt{};
        }
        const int64_t box = admm_box(mod);
        inside = inside && std::llabs(r.out[k].re) <= box && std::llabs(r.out[k].im) <= box;
      }
    }
  }
  const double first_db = 10 * std::log10(first_err / first_sig);
  const double admm_db = 10 * std::log10(admm_err / admm_sig);
  CHECK(first_db < -45, "first iteration against the MMSE record %.1f dB", first_db);
  CHECK(admm_db < -40, "fixed ADMM against double %.1f dB", admm_db);
  CHECK(inside, "ADMM output outside the box");
  CHECK(upper_zero, "layers at or above L not zero");
  std::printf("note: ADMM first iteration against MMSE %.1f dB, final against double %.1f dB\n", first_db, admm_db);
}

// ADMM BANKS AND JOBS

void test_admm_jobs() {
  Sizes sz = full_sizes();
  Rng rng(91);
  TenantCfg cfg;
  cfg.bundle = BUN_2;
  cfg.llr_scale = 0x200;
  Desc est;
  est.type = JOB_EST;
  est.prb0 = 2;
  est.nprb = 6;   // groups 1 to 3
  est.layers = 12;
  est.mask = 0xF;
  est.kind = KIND_ADMM;
  std::vector<CMat> hs;
  for (int g = 0; g < 3; ++g) hs.push_back(quantize16(rayleigh(rng, sz.ant, sz.lay), 1500.0));
  cfg.rho = 64 * 1500 * 1500 / 100;
  const Bank bank = est_job(sz, est, cfg, hs, 2000);
  CHECK(bank.words.size() == 3 * 25 + 3 * 6 && bank.admm.size() == 3 && bank.admm[2], "ADMM bank shape");
  for (int g = 0; g < 3; ++g) {
    const Header h = header_unpack(sz, bank.records[g].words[0]);
    CHECK(h.kind == KIND_ADMM && h.slot == 2000 + 75 + 6 * g && admm_side_addr(sz, 2000, 3, g) == h.slot,
          "group %d slot address %d", g, h.slot);
    for (int w = 0; w < 6; ++w) CHECK(bank.words[75 + 6 * g + w] == bank.records[g].side[w], "side word %d %d", g, w);
  }

  // UL job over the bank: matched filter, K iterations, demap with the ADMM header.
  Desc ul;
  ul.type = JOB_UL;
  ul.prb0 = 3;
  ul.nprb = 2;
  ul.layers = 12;
  ul.mod = MOD_QAM16;
  ul.iter = 3;
  std::vector<CVec> y;
  for (int v = 0; v < ul.nvec(); ++v) {
    const int group = (ul.prb0 * 12 + v) / 24 - 1;
    y.push_back(receive(sz, rng, hs[group], 12, MOD_QAM16, cfg.rho, nullptr));
  }
  const UlResult r = ul_job(sz, ul, cfg, bank, y, 1);
  bool match = r.llrs.size() == y.size();
  for (int v = 0; v < static_cast<int>(y.size()) && match; ++v) {
    const Record& rec = bank.records[(ul.prb0 * 12 + v) / 24 - 1];
    const Header h = header_unpack(sz, rec.words[0]);
    const CVec x = admm_iterate(sz, tile_set(sz, rec), apply(sz, rec, y[v], 12), h.beta, MOD_QAM16, 3).out;
    match = x == r.x[v] && demap(sz, h, x, MOD_QAM16, cfg.llr_scale, 12) == r.llrs[v];
  }
  CHECK(match, "ADMM UL job against the stage functions");

  // Sign agreement with the sent bits at a high SNR.
  cfg.rho = 64 * 1500 * 1500 / 10000;
  const Bank clean = est_job(sz, est, cfg, hs, 0);
  std::vector<std::vector<unsigned>> labels;
  y.clear();
  for (int v = 0; v < ul.nvec(); ++v) {
    const int group = (ul.prb0 * 12 + v) / 24 - 1;
    DVec s;
    y.push_back(receive(sz, rng, hs[group], 12, MOD_QAM16, cfg.rho, &s));
    std::vector<unsigned> lab(12);
    for (int l = 0; l < 12; ++l)
      for (unsigned b = 0; b < 16; ++b)
        if (std::abs(qam_point(MOD_QAM16, b) - s[l]) < 1e-9) lab[l] = b;
    labels.push_back(lab);
  }
  const UlResult rc = ul_job(sz, ul, cfg, clean, y, 1);
  int errors = 0;
  for (size_t v = 0; v < y.size(); ++v)
    for (int l = 0; l < 12; ++l)
      for (int b = 0; b < 4; ++b) errors += (rc.llrs[v][l * 4 + b] < 0) != (((labels[v][l] >> b) & 1u) != 0);
  CHECK(errors == 0, "ADMM at 40 dB: %d bit errors", errors);
}

// AUTO CHOICE

void test_auto() {
  Sizes sz = full_sizes();
  LdlOut l;
  l.min_pivot = 1000;
  l.exp = 30;
  CHECK(!filt_auto_choose(l, 256000, 0, 4) && filt_auto_choose(l, 256001, 0, 4), "threshold is strict");
  CHECK(!filt_auto_choose(l, 256001, 4, 4) && filt_auto_choose(l, 256001, 3, 4), "budget");
  CHECK(!filt_auto_choose(l, 0xFFFFFFFFu, 0, 0), "budget zero");
  l.exp = 40;
  l.min_pivot = (1 << 23) - 1;
  CHECK(!filt_auto_choose(l, 0xFFFFFFFFu, 0, 1), "large pivot, no overflow");

  // Five groups, the three weakest under the threshold and a budget of two: the first two of them in group
  // order take slots 0 and 1, the third stays MMSE.
  Rng rng(23);
  std::vector<CMat> hs;
  std::vector<double> piv;
  TenantCfg cfg;
  cfg.bundle = BUN_2;
  cfg.rho = 64 * 1000 * 1000 / 300;
  cfg.admm_budget = 2;
  for (int g = 0; g < 5; ++g) {
    CMat h = quantize16(rayleigh(rng, sz.ant, sz.lay), 1000.0);
    // Pull two users together by a different amount per group so the minimum pivots spread out.
    const double t = 0.3 + 0.15 * rng.below(5);
    for (int a = 0; a < sz.ant; ++a) {
      h[a * sz.lay + 3].re = std::llround(t * h[a * sz.lay + 3].re + (1 - t) * h[a * sz.lay + 7].re);
      h[a * sz.lay + 3].im = std::llround(t * h[a * sz.lay + 3].im + (1 - t) * h[a * sz.lay + 7].im);
    }
    const GramOut go = gram(sz, h, 0xF, 16, cfg.rho, 0);
    piv.push_back(std::ldexp(static_cast<double>(ldl(sz, go, 16).min_pivot), go.exp - 22));
    hs.push_back(h);
  }
  std::vector<double> sorted = piv;
  std::sort(sorted.begin(), sorted.end());
  CHECK(sorted[2] < sorted[3], "distinct pivots");
  cfg.auto_thr = static_cast<uint32_t>(std::floor(sorted[2])) + 1;
  std::vector<int> want;
  for (int g = 0; g < 5; ++g)
    if (piv[g] < cfg.auto_thr && want.size() < 2) want.push_back(g);
  CHECK(want.size() == 2 && cfg.auto_thr > sorted[2] && cfg.auto_thr < sorted[3], "threshold between groups");

  Desc est;
  est.type = JOB_EST;
  est.kind = KIND_AUTO;
  est.prb0 = 0;
  est.nprb = 10;
  est.layers = 16;
  est.mask = 0xF;
  const Bank bank = est_job(sz, est, cfg, hs, 8000);
  CHECK(bank.words.size() == 5 * 25 + 2 * 6, "AUTO bank size %zu", bank.words.size());
  int slot = 0;
  for (int g = 0; g < 5; ++g) {
    const bool admm = std::find(want.begin(), want.end(), g) != want.end();
    const Header h = header_unpack(sz, bank.records[g].words[0]);
    CHECK(bank.admm[g] == admm && h.kind == (admm ? KIND_ADMM : KIND_MMSE), "AUTO group %d kind %d", g, h.kind);
    if (!admm) continue;
    // 8000 + 125 + 6 s wraps past the 8,192 words of cmem.
    CHECK(h.slot == (8125 + 6 * slot) % 8192 && admm_side_addr(sz, 8000, 5, slot) == h.slot, "AUTO slot %d at %d",
          slot, h.slot);
    for (int w = 0; w < 6; ++w) CHECK(bank.words[125 + 6 * slot + w] == bank.records[g].side[w], "AUTO side word");
    ++slot;
  }

  // UL job over the AUTO bank: ADMM groups end inside the box, MMSE groups are the plain filter.
  Desc ul;
  ul.type = JOB_UL;
  ul.prb0 = 0;
  ul.nprb = 10;
  ul.layers = 16;
  ul.mod = MOD_QAM64;
  ul.iter = 2;
  std::vector<CVec> y;
  for (int v = 0; v < ul.nvec(); ++v) y.push_back(receive(sz, rng, hs[v / 24], 16, MOD_QAM64, cfg.rho, nullptr));
  const UlResult r = ul_job(sz, ul, cfg, bank, y, 0);
  bool ok = r.x.size() == y.size();
  for (int v = 0; v < static_cast<int>(y.size()) && ok; ++v) {
    const Record& rec = bank.records[v / 24];
    const CVec plain = apply(sz, rec, y[v], 16);
    ok = bank.admm[v / 24] ? r.x[v] == admm_detect(sz, rec, y[v], MOD_QAM64, 2, 16) : r.x[v] == plain;
  }
  CHECK(ok, "AUTO UL job per group kind");
}

// ZF PRECODER

void test_zf() {
  Sizes sz = full_sizes();
  Rng rng(55);

  // Alpha through the reciprocal unit.
  double worst = 0;
  for (int i = 0; i < 2000; ++i) {
    const int layers = 1 + rng.below(16);
    const uint32_t sigma2 = static_cast<uint32_t>(rng.next() >> (32 + rng.below(30)));
    const uint32_t power = static_cast<uint32_t>(rng.next() >> (32 + rng.below(31))) | 1u;
    const double want = std::min(static_cast<double>(layers) * sigma2 / power, 4294967295.0);
    const double got = zf_alpha_fixed(layers, sigma2, power);
    worst = std::max(worst, std::fabs(got - want) / (want * std::ldexp(1.0, -16) + 1.0));
  }
  CHECK(worst <= 1.0, "alpha off by %.2f of its bound", worst);
  CHECK(zf_alpha_fixed(16, 1000, 0) == 0, "P = 0");
  CHECK(zf_alpha_fixed(16, 0xFFFFFFFFu, 1) == 0xFFFFFFFFu, "alpha saturates");
  // 1/1 comes out as 8388576 x 2^-23, so 16 / 32 rounds down to 0 and 16 / 16 gives 1.
  CHECK(zf_alpha_fixed(4, 3, 1) == 12 && zf_alpha_fixed(16, 1, 16) == 1 && zf_alpha_fixed(16, 1, 32) == 0,
        "small alpha");

  // Records against the double precoder at the alpha the group used.
  TenantCfg cfg;
  cfg.bundle = BUN_2;
  Desc est;
  est.type = JOB_EST;
  est.kind = KIND_ZF;
  est.prb0 = 0;
  est.nprb = 2;
  double worst_db = -1e9, worst_power = 0;
  for (int trial = 0; trial < 16; ++trial) {
    est.layers = trial < 8 ? 16 : 1 + rng.below(16);
    est.mask = trial < 8 ? 0xF : 0xC;
    const double amp = 500.0 + 3000.0 * rng.uniform();
    const CMat h = mask_h(sz, quantize16(rayleigh(rng, sz.ant, sz.lay), amp), est.mask, est.layers);
    cfg.zf_power = static_cast<uint32_t>(std::ldexp(1.0, 20 + rng.below(11)) * (1.0 + rng.uniform()));
    const double alpha = 64.0 * amp * amp * std::pow(10.0, -(5 + rng.below(25)) / 10.0);
    cfg.zf_sigma2 = static_cast<uint32_t>(alpha * cfg.zf_power / est.layers);
    const uint32_t a_fixed = zf_alpha_fixed(est.layers, cfg.zf_sigma2, cfg.zf_power);
    const Bank bank = est_job(sz, est, cfg, {h});
    const Header hd = header_unpack(sz, bank.records[0].words[0]);
    CHECK(hd.kind == KIND_ZF && hd.layers == est.layers && hd.vexp == 0 && hd.slot == 0 && hd.beta == 0 &&
              hd.mu == std::vector<int>(sz.lay, 0) && hd.v == std::vector<int>(sz.lay, 0),
          "ZF header");

    const GramOut g = gram(sz, h, est.mask, est.layers, a_fixed, 0);
    const double a_eff = std::ldexp(static_cast<double>(g.nrho), g.exp - 22);
    const DMat p = rzf_double(sz, to_double(h), est.mask, est.layers, a_eff, cfg.zf_power);
    const CMat c = record_coefs(sz, bank.records[0]);
    double err = 0, sig = 0, frob = 0;
    int mantissa_max = 0;
    for (int k = 0; k < sz.lay; ++k)
      for (int a = 0; a < sz.ant; ++a) {
        const CDouble got = cd(c[k * sz.ant + a]) * std::ldexp(1.0, 12 - hd.shift);
        err += std::norm(got - p[a * sz.lay + k]);
        sig += std::norm(p[a * sz.lay + k]);
        frob += std::norm(got);
        mantissa_max = std::max<int>({mantissa_max, static_cast<int>(std::abs(c[k * sz.ant + a].re)),
                                      static_cast<int>(std::abs(c[k * sz.ant + a].im))});
      }
    worst_db = std::max(worst_db, 10 * std::log10(err / sig));
    worst_power = std::max(worst_power, std::fabs(frob / cfg.zf_power - 1.0));
    CHECK(hd.shift == 0 || hd.shift == 63 || (mantissa_max >= 512 && mantissa_max <= 2047), "ZF mantissa %d",
          mantissa_max);

    ZfScale zs;
    const LdlOut l = ldl(sz, g, est.layers);
    const Record again = zf_record(sz, l, h, est.layers, est.mask, cfg.zf_power, &zs);
    CHECK(again.words == bank.records[0].words, "zf_record against est_job");
    CHECK(zs.gm > 0 && zs.gm < (int64_t(1) << 25) && zs.nf < (uint64_t(1) << 54), "gain and norm ranges");
  }
  CHECK(worst_db < -45, "ZF coefficients against double %.1f dB", worst_db);
  CHECK(worst_power < 0.01, "ZF Frobenius norm squared off P by %.4f", worst_power);
  std::printf("note: ZF coefficients against double %.1f dB, power within %.4f\n", worst_db, worst_power);

  // P = 0 gives an all-zero precoder.
  cfg.zf_power = 0;
  est.layers = 4;
  est.mask = 0xF;
  const Bank zero = est_job(sz, est, cfg, {quantize16(rayleigh(rng, sz.ant, sz.lay), 1000.0)});
  CHECK(record_coefs(sz, zero.records[0]) == CMat(static_cast<size_t>(sz.lay) * sz.ant), "P = 0 precoder");
}

// DOWNLINK OP

void test_dl_apply() {
  Sizes sz = full_sizes();
  Record r;
  r.words.assign(sz.rec_words(), Bits(sz.cmem_w()));
  Header h;
  h.kind = KIND_ZF;
  h.shift = 2;
  h.layers = 3;
  r.words[0] = header_pack(sz, h);
  record_set_coef(sz, r, 0, 5, CInt{3, 0});
  record_set_coef(sz, r, 1, 5, CInt{0, 1});
  record_set_coef(sz, r, 2, 5, CInt{-2048, 2047});
  record_set_coef(sz, r, 0, 42, CInt{1, 1});      // straddles words 1 and 2
  CVec s(sz.lay);
  s[0] = CInt{1, -2};
  s[1] = CInt{2, 3};
  s[2] = CInt{0, 0};
  CVec y = dl_apply(sz, r, s, 3);
  // antenna 5: 3(1 - 2j) + j(2 + 3j) = 0 - 4j, >> 2 rounds to (0, -1)
  CHECK(y[5] == (CInt{0, -1}), "antenna 5 %lld %lld", (long long)y[5].re, (long long)y[5].im);
  // antenna 42: (1 + j)(1 - 2j) = 3 - j -> (1, 0)
  CHECK(y[42] == (CInt{1, 0}), "antenna 42 %lld %lld", (long long)y[42].re, (long long)y[42].im);

  // Layers at or above the op's count are zero, and the sum saturates at shift 0.
  s[2] = CInt{32767, 32767};
  CHECK(dl_apply(sz, r, s, 2)[5] == y[5], "layer above the count");
  h.shift = 0;
  r.words[0] = header_pack(sz, h);
  y = dl_apply(sz, r, s, 3);
  // (-2048 + 2047j)(32767 + 32767j) = -4095 x 32767 - 32767j
  CHECK(y[5].re == -32768 && y[5].im == -32768, "saturation %lld %lld", (long long)y[5].re, (long long)y[5].im);
  h.shift = 33;
  r.words[0] = header_pack(sz, h);
  CHECK(dl_apply(sz, r, s, 3)[5] == (CInt{0, 0}), "shift 33");
}

// MTR_DLOUT

void test_dlout() {
  Sizes sz = layout_sizes();
  std::vector<bool> clip;
  CVec y(sz.ant);
  y[0] = CInt{1000, -7};
  y[1] = CInt{1, -1};
  y[2] = CInt{-32768, 5};
  y[3] = CInt{3, 4};
  std::vector<uint32_t> g(sz.ant, 0x00004000u);
  CHECK(dl_scale(sz, y, g, &clip) == y && clip == std::vector<bool>(sz.ant, false), "unit gain");

  g[1] = 0x00002000u;                       // 0.5: 0.5 -> 1, -0.5 -> 0
  g[2] = 0x00008000u;                       // -2.0
  g[3] = 0x40000000u;                       // j
  g[0] = 0xC000C000u;                       // -1 - j
  CVec z = dl_scale(sz, y, g, &clip);
  CHECK(z[1] == (CInt{1, 0}), "half gain rounding");
  CHECK(z[2] == (CInt{32767, -10}) && clip[2], "negative gain clips %lld", (long long)z[2].re);
  CHECK(z[3] == (CInt{-4, 3}) && !clip[3], "gain j");
  CHECK(z[0] == (CInt{-1007, -993}), "gain -1 - j %lld %lld", (long long)z[0].re, (long long)z[0].im);

  // Clip counters: I and Q together count once, saturate at 65,535, read clears.
  DlOut out(sz);
  std::vector<uint32_t> two(sz.ant, 0x00007FFFu);   // just under 2.0
  CVec full(sz.ant, CInt{30000, -30000});
  DlOut::Result r = out.step(1, 3, true, false, full, two);
  CHECK(r.any_clip && out.clip(1, 0) == 1 && out.clip(0, 0) == 0, "one clip per antenna");
  for (int i = 0; i < 65540; ++i) out.step(1, 3, false, false, full, two);
  CHECK(out.clip(1, 7) == 65535, "clip counter saturates at %u", out.clip(1, 7));
  CHECK(out.read_clip(1, 7) == 65535 && out.clip(1, 7) == 0 && out.clip(1, 6) == 65535, "read clears");
  out.step(1, 3, false, false, full, two, false);
  CHECK(out.clip(1, 7) == 0, "vector in soft reset not counted");

  // Power: floor(sum / 4096) at the last vector, restart at every job start.
  DlOut pw(sz);
  const std::vector<uint32_t> unit(sz.ant, 0x4000u);
  CVec a(sz.ant, CInt{100, 0}), b(sz.ant, CInt{-30, 40});
  pw.step(2, 5, true, false, a, g);         // a job that never ends
  pw.step(2, 6, true, false, a, unit);
  r = pw.step(2, 6, false, true, b, unit);
  CHECK(r.report && pw.power(2, 0) == (10000u + 2500u) / 4096u && pw.report_register(2) == 0x10006u,
        "power report %u", pw.power(2, 0));
  pw.step(2, 6, true, false, CVec(sz.ant, CInt{2000, 2000}), unit);
  pw.soft_reset(2);
  r = pw.step(2, 6, false, true, CVec(sz.ant, CInt{64, 0}), unit);
  CHECK(pw.power(2, 3) == 1 && pw.reports(2) == 2, "sum restarts after a soft reset %u", pw.power(2, 3));

  // An aborted job and the job sixteen later with its id: the second sum starts afresh.
  pw.step(2, 9, true, false, CVec(sz.ant, CInt{2000, 2000}), unit);
  r = pw.step(2, 9, true, true, CVec(sz.ant, CInt{64, 0}), unit);
  CHECK(r.report && pw.power(2, 0) == 1 && pw.reports(2) == 3, "sum restarts at a job start with a repeated id %u",
        pw.power(2, 0));

  // Per-antenna form on packed samples, as the mtr_dlout testbench uses it.
  DlSample one = dl_scale(0x0003FFFDu, 0x40000000u);   // (-3 + 3j) j = -3 - 3j
  CHECK(one.z == 0xFFFDFFFDu && !one.clip, "packed sample 0x%08x", one.z);
  one = dl_scale(0x00008000u, 0x00008000u);             // -32768 x -2.0
  CHECK(one.z == 0x00007FFFu && one.clip, "packed clip 0x%08x", one.z);
  DlOutState packed(sz);
  std::vector<DlSample> samples(sz.ant, DlSample{0x00000040u, false});
  samples[2].clip = true;
  packed.vector(0, 1, true, false, samples);
  packed.vector(0, 1, false, true, samples);
  CHECK(packed.power(0, 2) == 2 && packed.clip(0, 2) == 2 && packed.clip(0, 1) == 0, "packed counting");

  // DL job over a ZF bank: gain per antenna, report from the whole job.
  Sizes fs = full_sizes();
  Rng rng(12);
  TenantCfg cfg;
  cfg.bundle = BUN_2;
  cfg.zf_power = 64u * 4096u * 4096u;
  cfg.zf_sigma2 = 1000000;
  cfg.dl_gain.assign(fs.ant, 0x00004000u);
  cfg.dl_gain[9] = 0x00006000u;
  Desc est;
  est.type = JOB_EST;
  est.kind = KIND_ZF;
  est.prb0 = 0;
  est.nprb = 4;
  est.layers = 8;
  est.mask = 0xF;
  std::vector<CMat> hs;
  for (int k = 0; k < 2; ++k) hs.push_back(quantize16(rayleigh(rng, fs.ant, fs.lay), 1000.0));
  const Bank bank = est_job(fs, est, cfg, hs);
  Desc dl;
  dl.type = JOB_DL;
  dl.prb0 = 1;
  dl.nprb = 2;
  dl.layers = 8;
  std::vector<CVec> s;
  for (int v = 0; v < dl.nvec(); ++v) {
    CVec e(fs.lay);
    for (int l = 0; l < fs.lay; ++l) {
      const CDouble q = qam_point(MOD_QAM64, rng.below(64));
      e[l] = CInt{std::llround(4096 * q.real()), std::llround(4096 * q.imag())};
    }
    s.push_back(e);
  }
  const DlResult res = dl_job(fs, dl, cfg, bank, s);
  CHECK(res.ant.size() == 24 && res.completion == completion_entry(0, ST_OK, JOB_DL, 0), "DL job shape");
  CHECK(res.beats.size() == 24 && res.beats[23].last && !res.beats[22].last && res.beats[5].ant == res.ant[5],
        "DL packet");
  const DlResult cut = dl_job(fs, dl, cfg, bank, std::vector<CVec>(s.begin(), s.begin() + 10), 2, ST_DEADLINE);
  CHECK(cut.beats.size() == 11 && cut.beats[10].ant == CVec(fs.ant) && cut.beats[10].last && cut.beats[10].tid == 2 &&
            cut.power.empty() && cut.completion == completion_entry(0, ST_DEADLINE, JOB_DL, 0),
        "terminated DL packet");
  CHECK(dl_job(fs, dl, cfg, bank, {}, 2, ST_DEADLINE).beats.empty(), "terminated DL job without vectors");
  CHECK(dl_packet(fs, 1, 0x5A, 7, {CVec(fs.ant)}, ST_OK)[0].user == 0x5A7, "DL TUSER");
  std::vector<DlResetPacket> open(3);
  open[0].beats = res.beats;
  open[0].complete = true;
  open[0].written = 3;
  open[1].beats = res.beats;
  open[1].written = 5;
  open[2].beats = res.beats;
  const DlResetOutcome reset = dl_soft_reset(fs, open);
  CHECK(reset.packets[0] == res.beats && reset.status[0] == ST_OK, "complete DL packet whole and OK");
  CHECK(reset.packets[1].size() == 6 && reset.packets[1][4].ant == res.beats[4].ant && !reset.packets[1][4].last &&
            reset.packets[1][5].ant == CVec(fs.ant) && reset.packets[1][5].last &&
            reset.packets[1][5].user == res.beats[0].user && reset.status[1] == ST_RESET,
        "DL packet cut after its written entries");
  CHECK(reset.packets[2].empty() && reset.status[2] == ST_RESET, "DL packet without entries leaves nothing");
  uint64_t sum9 = 0;
  double total = 0;
  bool same = true;
  for (int v = 0; v < 24; ++v) {
    const Record& rec = bank.records[(12 + v) / 24];
    const CVec pre = dl_apply(fs, rec, s[v], 8);
    same = same && pre == res.precoded[v] && dl_scale(fs, pre, cfg.dl_gain) == res.ant[v];
    sum9 += res.ant[v][9].re * res.ant[v][9].re + res.ant[v][9].im * res.ant[v][9].im;
    for (int a = 0; a < fs.ant; ++a) total += std::norm(cd(pre[a])) / 24;
  }
  CHECK(same, "DL job against the stage functions");
  CHECK(res.power[9] == sum9 / 4096, "DL power report of antenna 9");
  // Layers 8 to 15 carry symbols but the op zeroes them, so the output power is the 8-layer precoder's.
  CHECK(std::fabs(total / cfg.zf_power - 1.0) < 0.3, "precoded power %.3g against %u", total, cfg.zf_power);
}

void test_job_settings() {
  Sizes sz = layout_sizes();

  // LLR SCALE PER JOB
  DemapScale demap(sz);
  CHECK(demap.batch(1, false, 0x0040) == 0x0040, "first header after reset takes the committed scale");
  CHECK(demap.batch(1, false, 0x0011) == 0x0040, "later header of the job keeps its scale");
  CHECK(demap.batch(0, true, 0x0022) == 0x0022, "another tenant samples its own scale");
  CHECK(demap.batch(1, true, 0x0011) == 0x0011, "next job takes the new scale");
  demap.soft_reset(1);
  CHECK(demap.batch(1, false, 0x0055) == 0x0055, "first header after a soft reset samples again");
  CHECK(demap.batch(1, true, 0x01A0) == 0x01A0, "a job start samples whatever the job id");

  // DL GAINS PER JOB
  TenantCfg shadow;
  shadow.dl_gain.assign(sz.ant, 0x00004000u);
  DlGains gains(sz);
  CHECK(gains.first_vector(2, true, shadow)[0] == 0x00004000u && !gains.pending(2), "reset gains without a commit");
  shadow.dl_gain[0] = 0x00007000u;
  gains.commit(2);
  CHECK(gains.first_vector(2, false, shadow)[0] == 0x00004000u, "running job keeps its gains after a commit");
  shadow.dl_gain[1] = 0x00002000u;
  gains.soft_reset(2);
  CHECK(gains.pending(2), "a soft reset leaves the copy pending");
  std::vector<uint32_t> next = gains.first_vector(2, false, shadow);
  CHECK(next[0] == 0x00007000u && next[1] == 0x00002000u && !gains.pending(2),
        "first vector after the commit copies the shadow gains of its cycle");
  shadow.dl_gain[0] = 0x00001000u;
  CHECK(gains.first_vector(2, true, shadow)[0] == 0x00007000u, "a shadow write without a commit is not copied");
  gains.commit(2);
  CHECK(gains.first_vector(2, true, shadow)[0] == 0x00001000u, "a job start copies a pending set whatever the job id");
  CHECK(gains.committed(3)[0] == 0x00004000u, "other tenants keep their gains");
  CHECK(with_gains(shadow, next).dl_gain == next, "gains as a configuration");

  // DEADLINES OF A JOB
  TenantCfg cfg;
  cfg.ul_deadline = 1500;
  cfg.dl_lead = 400;
  const JobSettings js = push_settings(cfg);
  cfg.ul_deadline = 10;
  cfg.dl_lead = 20000;
  CHECK(js.ul_deadline == 1500 && js.dl_lead == 400, "settings kept from the push");
  CHECK(ul_deadline_cycle(1000, js) == 2501, "UL deadline more than 1500 cycles after the strobe");
  CHECK(lead_point_cycle(1000, 0, js, 3000) == 3600, "lead point 400 cycles before the predicted strobe");
  CHECK(lead_point_cycle(1000, 2000, js, 3000) == 2001, "lead point at an early strobe of x");
  const JobSettings whole = push_settings(cfg);
  CHECK(lead_point_cycle(1000, 0, whole, 3000) == 1001, "a lead of a symbol or more puts L(x) at the strobe of x - 1");
  CHECK(dl_charge_interval(10, js, 3000) == 9 && dl_charge_interval(10, whole, 3000) == 8, "DL charge interval");
}

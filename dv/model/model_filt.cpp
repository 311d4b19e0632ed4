#include <algorithm>
#include <cstdlib>

#include "mtr_model.h"

namespace mtr {

using i128 = __int128;

static int bitlen(uint64_t x) {
  int n = 0;
  while (x) {
    ++n;
    x >>= 1;
  }
  return n;
}

static int bitlen128(i128 x) {
  int n = 0;
  while (x > 0) {
    ++n;
    x >>= 1;
  }
  return n;
}

// round(x >> s), half up; s = 0 leaves x.
static i128 round_right(i128 x, int s) {
  if (s <= 0) return x;
  return (x + (i128(1) << (s - 1))) >> s;
}

static int64_t clamp128(i128 x, int64_t lo, int64_t hi) {
  return x < lo ? lo : (x > hi ? hi : static_cast<int64_t>(x));
}

// INVERSE

FiltInverse filt_inverse(const Sizes& sz, const LdlOut& l, int layers) {
  const int n = sz.lay;
  FiltInverse inv;

  // Alignment
  inv.e_min = l.dinv_exp[0];
  for (int k = 0; k < layers; ++k) inv.e_min = std::min(inv.e_min, l.dinv_exp[k]);
  std::vector<int64_t> q(n, 0);
  for (int k = 0; k < layers; ++k) q[k] = static_cast<int64_t>(round_right(l.dinv[k], l.dinv_exp[k] - inv.e_min));

  // Unit lower triangular M with the diagonal made explicit
  CMat m(static_cast<size_t>(n) * n);
  for (int k = 0; k < n; ++k) {
    for (int c = 0; c < k; ++c) m[k * n + c] = l.linv[k * n + c];
    m[k * n + k] = CInt{int64_t(1) << 18, 0};
  }

  // Scaled rows
  CMat p(static_cast<size_t>(n) * n);
  for (int k = 0; k < n; ++k)
    for (int c = 0; c < n; ++c) {
      p[k * n + c].re = saturate(static_cast<int64_t>(round_right(i128(q[k]) * m[k * n + c].re, 23)), 24);
      p[k * n + c].im = saturate(static_cast<int64_t>(round_right(i128(q[k]) * m[k * n + c].im, 23)), 24);
    }

  // Products C[i][j] = sum_k P[k][j] conj(M[k][i])
  std::vector<i128> cre(static_cast<size_t>(n) * n, 0), cim(static_cast<size_t>(n) * n, 0);
  for (int i = 0; i < n; ++i)
    for (int j = i; j < n; ++j) {
      i128 re = 0, im = 0;
      for (int k = 0; k < n; ++k) {
        const CInt& a = p[k * n + j];
        const CInt& b = m[k * n + i];
        re += i128(a.re) * b.re + i128(a.im) * b.im;
        im += i128(a.im) * b.re - i128(a.re) * b.im;
      }
      cre[i * n + j] = re;
      cim[i * n + j] = i == j ? 0 : im;
    }

  // Block exponent
  i128 cmax = 0;
  for (int i = 0; i < layers; ++i) cmax = std::max(cmax, cre[i * n + i]);
  inv.sb = std::max(bitlen128(cmax) - 23, 0);
  inv.b = inv.sb - 14 - inv.e_min;

  // Mantissas
  inv.u.assign(static_cast<size_t>(n) * n, CInt{});
  for (int i = 0; i < layers; ++i)
    for (int j = i; j < layers; ++j) {
      inv.u[i * n + j].re = clamp128(round_right(cre[i * n + j], inv.sb), -(1 << 23), (1 << 23) - 1);
      inv.u[i * n + j].im = clamp128(round_right(cim[i * n + j], inv.sb), -(1 << 23), (1 << 23) - 1);
    }
  return inv;
}

// FILTER PRODUCT

CMat filt_product(const Sizes& sz, const FiltInverse& inv, const CMat& h, int layers) {
  const int n = sz.lay;
  CMat f(static_cast<size_t>(n) * sz.ant);
  for (int k = 0; k < layers; ++k)
    for (int a = 0; a < sz.ant; ++a) {
      int64_t re = 0, im = 0;
      for (int j = 0; j < n; ++j) {
        // U below the diagonal is the conjugate of its mirror.
        CInt u = j >= k ? inv.u[k * n + j] : CInt{inv.u[j * n + k].re, -inv.u[j * n + k].im};
        const CInt& y = h[a * n + j];
        re += u.re * y.re + u.im * y.im;
        im += u.im * y.re - u.re * y.im;
      }
      f[k * sz.ant + a] = CInt{re, im};
    }
  return f;
}

// RECORD

Record record_pack(const Sizes& sz, const Header& h, const CMat& w) {
  Record r;
  r.words.assign(sz.rec_words(), Bits(sz.cmem_w()));
  r.words[0] = header_pack(sz, h);
  for (int k = 0; k < sz.lay; ++k)
    for (int a = 0; a < sz.ant; ++a) record_set_coef(sz, r, k, a, w[k * sz.ant + a]);
  return r;
}

// Scaling to Q.32 of the gain
static int64_t scale_q32(i128 x, int s) {
  s = std::max(-63, std::min(41, s));
  i128 v = s >= 0 ? x << s : round_right(x, -s);
  return clamp128(v, 0, (int64_t(1) << 40) - 1);
}

// Scaling to Q.64 of the variance, for x below 2^57
static i128 scale_q64(i128 x, int s) {
  const i128 top = (i128(1) << 72) - 1;
  s = std::max(-64, std::min(72, s));
  if (s >= 0) return x > (top >> s) ? top : x << s;
  return std::min(round_right(x, -s), top);
}

// Interference of layer k as Q x 2^(2 sX + 2b - 44)
struct Interference {
  i128 q = 0;
  int sx = 0;
};

static Interference interference(const Sizes& sz, const FiltInverse& inv, const LdlOut& l, int layers, int k) {
  const int n = sz.lay;
  const int64_t slim = (int64_t(1) << 24) - 1;

  // Scaled row
  std::vector<CInt> x(n);
  int64_t xmax = 0;
  for (int j = 0; j < layers; ++j) {
    if (j == k) continue;
    const int64_t s = std::min<int64_t>(l.nrho + l.delta[j], slim);
    const CInt u = j > k ? inv.u[k * n + j] : CInt{inv.u[j * n + k].re, -inv.u[j * n + k].im};
    x[j] = CInt{u.re * s, u.im * s};
    xmax = std::max<int64_t>({xmax, std::abs(x[j].re), std::abs(x[j].im)});
  }

  // Block shift and sum of squares
  Interference r;
  r.sx = std::max(bitlen(static_cast<uint64_t>(xmax)) - 26, 0);
  for (int j = 0; j < layers; ++j) {
    if (j == k) continue;
    const i128 re = round_right(x[j].re, r.sx);
    const i128 im = round_right(x[j].im, r.sx);
    r.q += re * re + im * im;
  }
  return r;
}

// Coefficient step: 12-bit mantissas of f with the exponent offset c, and the record shift.
static CMat quantize12(const CMat& f, int c, int* shift_out) {
  int64_t fmax = 0;
  for (const CInt& e : f) fmax = std::max<int64_t>({fmax, std::abs(e.re), std::abs(e.im)});
  const int bf = bitlen(static_cast<uint64_t>(fmax));
  const int shift = std::min(std::max(11 - bf - c, 0), 63);
  const int z = std::min(std::max(shift + c, -46), 12);
  CMat w(f.size());
  for (size_t i = 0; i < f.size(); ++i) {
    if (z >= 0) {
      w[i].re = saturate(f[i].re * (int64_t(1) << z), 12);
      w[i].im = saturate(f[i].im * (int64_t(1) << z), 12);
    } else {
      w[i].re = saturate(static_cast<int64_t>(round_right(f[i].re, -z)), 12);
      w[i].im = saturate(static_cast<int64_t>(round_right(f[i].im, -z)), 12);
    }
  }
  *shift_out = shift;
  return w;
}

// Gain step: T_k = (rho + delta_k) B[k][k] in Q.32.
static int64_t gain_t(const Sizes& sz, const FiltInverse& inv, const LdlOut& l, int k) {
  const i128 tau = i128(l.nrho + l.delta[k]) * inv.u[k * sz.lay + k].re;
  return std::min<int64_t>(scale_q32(tau, inv.b + 10), (int64_t(1) << 33) - 1);
}

// Variance exponent step: vexp and the v fields from V_k in Q.64.
static void variance_fields(const std::vector<i128>& var, int layers, Header& hd) {
  i128 vmax = 0;
  for (int k = 0; k < layers; ++k) vmax = std::max(vmax, var[k]);
  const int bv = bitlen128(vmax);
  if (vmax == 0) {
    hd.vexp = 0;
    return;
  }
  hd.vexp = bv - 64;
  for (int k = 0; k < layers; ++k) {
    if (bv > 16)
      hd.v[k] = static_cast<int>(std::min<i128>(round_right(var[k], bv - 16), 65535));
    else
      hd.v[k] = static_cast<int>(var[k] << (16 - bv));
  }
}

static Record admm_record(const Sizes& sz, const LdlOut& l, const CMat& h, const FiltParams& p);

Record filt(const Sizes& sz, const LdlOut& l, const CMat& h_in, const FiltParams& p) {
  const int n = sz.lay;
  const int layers = p.layers;
  const CMat h = mask_h(sz, h_in, p.mask, layers);
  if (p.kind == KIND_ADMM || (p.kind == KIND_AUTO && p.auto_use_admm)) return admm_record(sz, l, h, p);
  if (p.kind == KIND_ZF) return zf_record(sz, l, h, layers, p.mask, p.zf_power);
  const FiltInverse inv = filt_inverse(sz, l, layers);
  const CMat f = filt_product(sz, inv, h, layers);

  // COEFFICIENTS
  int shift = 0;
  const CMat w = quantize12(f, inv.sb - inv.e_min - l.exp - 2, &shift);

  Header hd;
  hd.kind = KIND_MMSE;
  hd.shift = shift;
  hd.layers = layers;
  hd.floor_hit = l.floor_hit;
  hd.slot = 0;
  hd.mu.assign(n, 0);
  hd.v.assign(n, 0);

  // GAIN
  const int64_t rho = l.nrho;
  for (int k = 0; k < layers; ++k) {
    const i128 mu = round_right((i128(1) << 32) - gain_t(sz, inv, l, k), 17);
    hd.mu[k] = static_cast<int>(clamp128(mu, 0, 65535));
  }

  // ERROR VARIANCE
  const i128 vtop = (i128(1) << 72) - 1;
  std::vector<i128> var(n, 0);
  for (int k = 0; k < layers; ++k) {
    const Interference x = interference(sz, inv, l, layers, k);
    i128 sum = 0;
    for (int a = 0; a < sz.ant; ++a) {
      const CInt& e = w[k * sz.ant + a];
      sum += i128(e.re) * e.re + i128(e.im) * e.im;
    }
    const i128 noise = i128(rho) * sum;
    var[k] = std::min(scale_q64(noise, l.exp + 18 - 2 * shift) + scale_q64(x.q, 2 * x.sx + 2 * inv.b + 20), vtop);
  }

  variance_fields(var, layers, hd);
  return record_pack(sz, hd, w);
}

// ADMM RECORD

static Record admm_record(const Sizes& sz, const LdlOut& l, const CMat& h, const FiltParams& p) {
  const int n = sz.lay;
  const int layers = p.layers;
  const FiltInverse inv = filt_inverse(sz, l, layers);

  // MATCHED FILTER, F'[k][a] = conj(H[a][k]) in the u scale
  CMat f(static_cast<size_t>(n) * sz.ant);
  for (int k = 0; k < layers; ++k)
    for (int a = 0; a < sz.ant; ++a) f[k * sz.ant + a] = CInt{h[a * n + k].re, -h[a * n + k].im};
  int shift = 0;
  const CMat w = quantize12(f, 12 - l.exp, &shift);

  // TILE COEFFICIENTS
  int64_t umax = 0;
  for (int i = 0; i < layers; ++i)
    for (int j = i; j < layers; ++j)
      umax = std::max<int64_t>({umax, std::abs(inv.u[i * n + j].re), std::abs(inv.u[i * n + j].im)});
  const int bt = bitlen(static_cast<uint64_t>(umax));
  TileSet t;
  t.tshift = std::min(std::max(11 - bt - inv.b, 0), 63);
  const int zt = std::min(std::max(t.tshift + inv.b, -46), 12);
  auto q12 = [zt](int64_t v) {
    return zt >= 0 ? saturate(v * (int64_t(1) << zt), 12) : saturate(static_cast<int64_t>(round_right(v, -zt)), 12);
  };
  t.a.assign(static_cast<size_t>(n) * n, CInt{});
  for (int i = 0; i < layers; ++i)
    for (int j = i; j < layers; ++j) t.a[i * n + j] = CInt{q12(inv.u[i * n + j].re), q12(inv.u[i * n + j].im)};
  // A mirrored -(-2048) would need 13 bits, so the lower triangle clamps it to 2047.
  for (int i = 0; i < layers; ++i)
    for (int j = 0; j < i; ++j) t.a[i * n + j] = CInt{t.a[j * n + i].re, std::min<int64_t>(-t.a[j * n + i].im, 2047)};

  // HEADER
  Header hd;
  hd.kind = KIND_ADMM;
  hd.shift = shift;
  hd.layers = layers;
  hd.floor_hit = l.floor_hit;
  hd.tshift = t.tshift;
  hd.slot = p.side_addr;
  hd.beta = l.nrho;
  hd.mu.assign(n, 0);
  hd.v.assign(n, 0);
  std::vector<i128> var(n, 0);
  for (int k = 0; k < layers; ++k) {
    hd.mu[k] = 32768;
    var[k] = i128(gain_t(sz, inv, l, k)) << 32;
  }
  variance_fields(var, layers, hd);

  Record r = record_pack(sz, hd, w);
  r.side = tile_words(sz, t);
  return r;
}

// AUTO CHOICE

bool filt_auto_choose(const LdlOut& l, uint32_t auto_thr, int admm_used, int admm_budget) {
  return (i128(l.min_pivot) << l.exp) < (i128(auto_thr) << 22) && admm_used < admm_budget;
}

}  // namespace mtr

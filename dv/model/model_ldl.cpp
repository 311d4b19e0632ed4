#include <algorithm>
#include <cmath>

#include "mtr_model.h"

namespace mtr {

// RECIPROCAL AND INVERSE SQUARE ROOT

static int lead_one(uint64_t x) {
  int p = -1;
  while (x) {
    ++p;
    x >>= 1;
  }
  return p;
}

static int64_t mantissa24(uint64_t x, int p) {
  return p <= 23 ? static_cast<int64_t>(x << (23 - p)) : static_cast<int64_t>(x >> (p - 23));
}

int recip_table(int index) {
  const int64_t den = 513 + 2 * index;
  return static_cast<int>(((int64_t(1) << 26) + den) / (2 * den));
}

int rsqrt_table(int index) {
  const int o = (index >> 7) & 1;
  const int f = index & 0x7F;
  const double value = 65536.0 / std::sqrt((1.0 + (2.0 * f + 1.0) / 256.0) * (o ? 2.0 : 1.0));
  return static_cast<int>(std::floor(value + 0.5));
}

MantExp recip(uint64_t x) {
  if (x == 0) return MantExp{0, 0};
  const int p = lead_one(x);
  const int64_t f = mantissa24(x, p);
  const int64_t t_i = recip_table(static_cast<int>((f >> 15) & 0xFF));
  const int64_t u = f * t_i;
  const int64_t t = ((int64_t(1) << 40) - u + (int64_t(1) << 14)) >> 15;
  const int64_t v = t_i * t;
  return MantExp{(v + (int64_t(1) << 16)) >> 17, p};
}

MantExp rsqrt(uint64_t x) {
  if (x == 0) return MantExp{0, 0};
  const int p = lead_one(x);
  const int q = p >> 1;
  const int o = p & 1;
  const int64_t f = mantissa24(x, p);
  const int64_t r = rsqrt_table((o << 7) | static_cast<int>((f >> 16) & 0x7F));
  const int64_t s = (r * r + (int64_t(1) << 7)) >> 8;
  const int64_t u = f * s;
  const int64_t h = ((int64_t(3) << 47) - (u << o) + (int64_t(1) << 22)) >> 23;
  const int64_t v = r * h;
  return MantExp{(v + (int64_t(1) << 17)) >> 18, q};
}

// LDL AND INVERSION

static int64_t rnd18(int64_t p) { return (p + (int64_t(1) << 17)) >> 18; }

// conj(a) * b, each part rounded by rnd18.
static CInt conj_mul_rnd18(const CInt& a, const CInt& b) {
  int64_t re = a.re * b.re + a.im * b.im;
  int64_t im = a.re * b.im - a.im * b.re;
  return CInt{rnd18(re), rnd18(im)};
}

LdlOut ldl(const Sizes& sz, const GramOut& g, int layers) {
  const int n = sz.lay;
  LdlOut out;
  out.exp = g.exp;
  out.nrho = g.nrho;
  out.linv.assign(static_cast<size_t>(n) * n, CInt{});
  out.lh.assign(static_cast<size_t>(n) * n, CInt{});
  out.dinv.assign(n, 0);
  out.dinv_exp.assign(n, 0);
  out.pivot.assign(n, 0);
  out.delta.assign(n, 0);

  // A is the regularized normalized Gram, upper triangle only; B is L^-1 in Q5.18.
  CMat a = g.g;
  for (int i = 0; i < n; ++i) a[i * n + i].re += g.nrho;
  CMat b(static_cast<size_t>(n) * n, CInt{});
  for (int i = 0; i < n; ++i) b[i * n + i].re = int64_t(1) << 18;

  const int64_t floor_eff = std::max<int64_t>(g.nfloor, 1);
  int64_t min_pivot = 0;
  bool have_min = false;

  for (int k = 0; k < n; ++k) {
    // PIVOT
    int64_t d = int64_t(1) << 22;
    int64_t delta = 0;
    if (k < layers) {
      int64_t p = a[k * n + k].re;
      if (p < floor_eff) {
        d = floor_eff;
        delta = floor_eff - p;
      } else {
        d = p;
      }
      if (!have_min || d < min_pivot) min_pivot = d;
      have_min = true;
    }
    out.pivot[k] = d;
    out.delta[k] = delta;
    if (delta != 0) {
      if (!out.floor_hit) out.k_first = k;
      out.floor_hit = true;
      ++out.n_floor;
    }

    // RECIPROCAL
    MantExp r = recip(static_cast<uint64_t>(d));
    out.dinv[k] = r.mant;
    out.dinv_exp[k] = r.exp;

    // ROW OF L^H
    std::vector<CInt> w(n);
    for (int j = k + 1; j < n; ++j) {
      const CInt& akj = a[k * n + j];
      const int sh = 5 + r.exp;
      const int64_t half = int64_t(1) << (4 + r.exp);
      w[j].re = saturate((akj.re * r.mant + half) >> sh, 24);
      w[j].im = saturate((akj.im * r.mant + half) >> sh, 24);
      out.lh[k * n + j] = w[j];
    }

    // UPDATES, reading only row k, which this step does not write
    for (int i = k + 1; i < n; ++i) {
      const CInt aki = a[k * n + i];
      for (int j = i; j < n; ++j) {
        CInt t = conj_mul_rnd18(aki, w[j]);
        a[i * n + j].re = saturate(a[i * n + j].re - t.re, 24);
        a[i * n + j].im = saturate(a[i * n + j].im - t.im, 24);
      }
      for (int c = 0; c <= k; ++c) {
        CInt t = conj_mul_rnd18(w[i], b[k * n + c]);
        b[i * n + c].re = saturate(b[i * n + c].re - t.re, 24);
        b[i * n + c].im = saturate(b[i * n + c].im - t.im, 24);
      }
      a[i * n + i].im = 0;
    }
  }

  for (int i = 0; i < n; ++i)
    for (int c = 0; c < i; ++c) out.linv[i * n + c] = b[i * n + c];
  out.min_pivot = min_pivot;
  return out;
}

uint32_t pivot_event_info(const LdlOut& l, int jid) {
  return ((static_cast<uint32_t>(jid) & 0xFu) << 11) | ((static_cast<uint32_t>(l.k_first) & 0xFu) << 5) |
         (static_cast<uint32_t>(l.n_floor) & 0x1Fu);
}

Bits ldl_linv_beat(const Sizes& sz, const LdlOut& l, int row) {
  Bits beat(48 * sz.lay);
  for (int c = 0; c < sz.lay; ++c) {
    const CInt& e = l.linv[row * sz.lay + c];
    beat.set(48 * c, 24, static_cast<uint64_t>(e.re));
    beat.set(48 * c + 24, 24, static_cast<uint64_t>(e.im));
  }
  return beat;
}

}  // namespace mtr

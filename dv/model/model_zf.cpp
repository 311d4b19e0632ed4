#include <algorithm>
#include <cstdlib>

#include "mtr_model.h"

namespace mtr {

using i128 = __int128;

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

static int floor_half(int t) { return t >= 0 ? t / 2 : -((-t + 1) / 2); }

// REGULARIZATION

uint32_t zf_alpha_fixed(int layers, uint32_t sigma2, uint32_t power) {
  const MantExp r = recip(power);
  const i128 product = i128(layers) * sigma2 * r.mant;
  const i128 alpha = round_right(product, 23 + r.exp);
  return static_cast<uint32_t>(std::min<i128>(alpha, (i128(1) << 32) - 1));
}

// PRECODER RECORD

Record zf_record(const Sizes& sz, const LdlOut& l, const CMat& h, int layers, unsigned mask, uint32_t power,
                 ZfScale* scale) {
  const CMat hm = mask_h(sz, h, mask, layers);
  const FiltInverse inv = filt_inverse(sz, l, layers);
  const CMat f = filt_product(sz, inv, hm, layers);
  ZfScale zs;

  // NORM
  zs.sn = std::max(floor_half(l.exp - inv.b + 24) - 20, 0);
  i128 nf = 0;
  for (const CInt& e : f) {
    const int64_t re = saturate(static_cast<int64_t>(round_right(e.re, zs.sn)), 22);
    const int64_t im = saturate(static_cast<int64_t>(round_right(e.im, zs.sn)), 22);
    nf += i128(re) * re + i128(im) * im;
  }
  zs.nf = static_cast<uint64_t>(nf);

  // GAIN
  zs.r1 = rsqrt(zs.nf);
  zs.r2 = rsqrt(power);
  zs.s = static_cast<int64_t>(round_right(i128(power) * zs.r2.mant, 2 * zs.r2.exp));
  zs.gm = static_cast<int64_t>(round_right(i128(zs.s) * zs.r1.mant, 23));

  // COEFFICIENTS
  int64_t fmax = 0;
  for (const CInt& e : f) fmax = std::max<int64_t>({fmax, std::abs(e.re), std::abs(e.im)});
  zs.bf = bitlen128(fmax);
  zs.sf = std::max(zs.bf - 23, 0);
  zs.bg = bitlen128(zs.gm);
  const int q1 = zs.r1.exp, q2 = zs.r2.exp;
  zs.shift = std::min(std::max(46 - zs.bf - zs.bg - q2 + q1 + zs.sn, 0), 63);
  zs.z = std::min(std::max(zs.shift + zs.sf + q2 - q1 - zs.sn - 35, -52), 12);
  auto coef = [&](int64_t v) {
    const i128 p = round_right(v, zs.sf) * zs.gm;
    const i128 q = zs.z >= 0 ? p * (i128(1) << zs.z) : round_right(p, -zs.z);
    return static_cast<int64_t>(std::min<i128>(std::max<i128>(q, -2048), 2047));
  };
  CMat w(f.size());
  for (size_t i = 0; i < f.size(); ++i) w[i] = CInt{coef(f[i].re), coef(f[i].im)};

  // HEADER
  Header hd;
  hd.kind = KIND_ZF;
  hd.shift = zs.shift;
  hd.layers = layers;
  hd.floor_hit = l.floor_hit;
  hd.mu.assign(sz.lay, 0);
  hd.v.assign(sz.lay, 0);
  if (scale) *scale = zs;
  return record_pack(sz, hd, w);
}

}  // namespace mtr

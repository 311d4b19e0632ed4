#include "mtr_model.h"

namespace mtr {

// HEADER WORD

Header header_unpack(const Sizes& sz, const Bits& word) {
  Header h;
  h.kind = static_cast<int>(word.get(0, 2));
  h.shift = static_cast<int>(word.get(8, 6));
  h.layers = static_cast<int>(word.get(16, 5));
  h.floor_hit = word.get(24, 1) != 0;
  h.vexp = static_cast<int>(word.get_signed(32, 8));
  h.slot = static_cast<int>(word.get(48, 16));
  h.tshift = static_cast<int>(word.get(40, 6));
  h.beta = static_cast<int64_t>(word.get(64 + 32 * sz.lay, 24));
  h.mu.assign(sz.lay, 0);
  h.v.assign(sz.lay, 0);
  for (int k = 0; k < sz.lay; ++k) {
    h.mu[k] = static_cast<int>(word.get(64 + 32 * k, 16));
    h.v[k] = static_cast<int>(word.get(80 + 32 * k, 16));
  }
  return h;
}

Bits header_pack(const Sizes& sz, const Header& h) {
  Bits word(sz.cmem_w());
  word.set(0, 2, static_cast<uint64_t>(h.kind));
  word.set(8, 6, static_cast<uint64_t>(h.shift));
  word.set(16, 5, static_cast<uint64_t>(h.layers));
  word.set(24, 1, h.floor_hit ? 1 : 0);
  word.set(32, 8, static_cast<uint64_t>(h.vexp));
  word.set(48, 16, static_cast<uint64_t>(h.slot));
  word.set(40, 6, static_cast<uint64_t>(h.tshift));
  word.set(64 + 32 * sz.lay, 24, static_cast<uint64_t>(h.beta));
  for (int k = 0; k < sz.lay; ++k) {
    word.set(64 + 32 * k, 16, k < static_cast<int>(h.mu.size()) ? static_cast<uint64_t>(h.mu[k]) : 0);
    word.set(80 + 32 * k, 16, k < static_cast<int>(h.v.size()) ? static_cast<uint64_t>(h.v[k]) : 0);
  }
  return word;
}

// COEFFICIENTS

// Words 1..REC_CWORDS form one vector, word 1 low; a 24-bit coefficient can straddle two words.
static uint64_t coef_field(const Record& r, int width, int bit, int w) {
  const int word = bit / width, off = bit % width;
  if (off + w <= width) return r.words.at(1 + word).get(off, w);
  const int low = width - off;
  return r.words.at(1 + word).get(off, low) | (r.words.at(2 + word).get(0, w - low) << low);
}

static int64_t sign_extend(uint64_t v, int w) {
  if ((v >> (w - 1)) & 1u) v |= ~0ull << w;
  return static_cast<int64_t>(v);
}

void record_set_coef(const Sizes& sz, Record& r, int layer, int antenna, const CInt& w) {
  const int width = sz.cmem_w();
  const int bit = 24 * (layer * sz.ant + antenna);
  const uint64_t v = (static_cast<uint64_t>(w.re) & 0xFFFu) | ((static_cast<uint64_t>(w.im) & 0xFFFu) << 12);
  const int word = bit / width, off = bit % width;
  if (off + 24 <= width) {
    r.words.at(1 + word).set(off, 24, v);
  } else {
    const int low = width - off;
    r.words.at(1 + word).set(off, low, v);
    r.words.at(2 + word).set(0, 24 - low, v >> low);
  }
}

CMat record_coefs(const Sizes& sz, const Record& r) {
  const int width = sz.cmem_w();
  CMat c(static_cast<size_t>(sz.lay) * sz.ant);
  for (int n = 0; n < sz.lay * sz.ant; ++n) {
    const uint64_t v = coef_field(r, width, 24 * n, 24);
    c[n].re = sign_extend(v & 0xFFFu, 12);
    c[n].im = sign_extend(v >> 12, 12);
  }
  return c;
}

// APPLY

CVec apply(const Sizes& sz, const Record& r, const CVec& y, int layers) {
  const Header h = header_unpack(sz, r.words.at(0));
  const CMat c = record_coefs(sz, r);
  if (layers < 0) layers = h.layers;
  CVec x(sz.lay);
  for (int k = 0; k < layers && k < sz.lay; ++k) {
    int64_t re = 0;
    int64_t im = 0;
    for (int a = 0; a < sz.ant; ++a) {
      const CInt& w = c[k * sz.ant + a];
      re += w.re * y[a].re - w.im * y[a].im;
      im += w.re * y[a].im + w.im * y[a].re;
    }
    x[k].re = saturate(round_shift(re, h.shift), 16);
    x[k].im = saturate(round_shift(im, h.shift), 16);
  }
  return x;
}

}  // namespace mtr

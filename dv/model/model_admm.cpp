#include <algorithm>

#include "mtr_model.h"

namespace mtr {

// SIDE SLOT

int admm_side_addr(const Sizes& sz, int base, int groups, int slot) {
  return (base + sz.rec_words() * groups + side_words(sz) * slot) % sz.cmem_depth();
}

std::vector<Bits> tile_words(const Sizes& sz, const TileSet& t) {
  const int width = sz.cmem_w();
  std::vector<Bits> words(side_words(sz), Bits(width));
  for (int n = 0; n < sz.lay * sz.lay; ++n) {
    const CInt& e = t.a[n];
    const uint64_t v = (static_cast<uint64_t>(e.re) & 0xFFFu) | ((static_cast<uint64_t>(e.im) & 0xFFFu) << 12);
    const int bit = 24 * n, word = bit / width, off = bit % width;
    if (off + 24 <= width) {
      words[word].set(off, 24, v);
    } else {
      const int low = width - off;
      words[word].set(off, low, v);
      words[word + 1].set(0, 24 - low, v >> low);
    }
  }
  return words;
}

TileSet tile_set(const Sizes& sz, const std::vector<Bits>& words, int tshift) {
  const int width = sz.cmem_w();
  TileSet t;
  t.tshift = tshift;
  t.a.assign(static_cast<size_t>(sz.lay) * sz.lay, CInt{});
  for (int n = 0; n < sz.lay * sz.lay; ++n) {
    const int bit = 24 * n, word = bit / width, off = bit % width;
    uint64_t v = 0;
    if (off + 24 <= width) {
      v = words.at(word).get(off, 24);
    } else {
      const int low = width - off;
      v = words.at(word).get(off, low) | (words.at(word + 1).get(0, 24 - low) << low);
    }
    Bits b(24);
    b.set(0, 24, v);
    t.a[n] = CInt{b.get_signed(0, 12), b.get_signed(12, 12)};
  }
  return t;
}

TileSet tile_set(const Sizes& sz, const Record& r) {
  const Header h = header_unpack(sz, r.words.at(0));
  if (r.side.empty()) return tile_set(sz, std::vector<Bits>(side_words(sz), Bits(sz.cmem_w())), h.tshift);
  return tile_set(sz, r.side, h.tshift);
}

// TILE OP

CVec tile_apply(const Sizes& sz, const TileSet& t, const CVec& u) {
  const int n = sz.lay;
  CVec x(n);
  for (int i = 0; i < n; ++i) {
    int64_t re = 0, im = 0;
    for (int j = 0; j < n; ++j) {
      const CInt& a = t.a[i * n + j];
      re += a.re * u[j].re - a.im * u[j].im;
      im += a.re * u[j].im + a.im * u[j].re;
    }
    x[i] = CInt{saturate(round_shift(re, t.tshift), 16), saturate(round_shift(im, t.tshift), 16)};
  }
  return x;
}

std::vector<CVec> tile_op(const Sizes& sz, const TileSet& t, const std::vector<CVec>& u) {
  std::vector<CVec> x;
  for (int k = 0; k < tiles(sz); ++k)
    x.push_back(k < static_cast<int>(u.size()) ? tile_apply(sz, t, u[k]) : tile_apply(sz, t, CVec(sz.lay)));
  return x;
}

Bits tile_vector_bits(const Sizes& sz, const std::vector<CVec>& v) {
  Bits b(tiles(sz) * 32 * sz.lay);
  for (int k = 0; k < tiles(sz) && k < static_cast<int>(v.size()); ++k) {
    const Bits part = pack_cvec16(v[k]);
    for (int i = 0; i < part.width; i += 64) b.set(k * 32 * sz.lay + i, std::min(64, part.width - i), part.get(i, 64));
  }
  return b;
}

// ITERATIONS

int64_t admm_box(int mod) {
  static const int64_t kBox[4] = {2896, 3886, 4424, 4712};
  return kBox[mod & 3];
}

static int64_t clip_box(int64_t v, int64_t box) { return std::min(std::max(v, -box), box); }

CVec admm_penalty(const CVec& m, const CVec& d, int64_t beta) {
  CVec u(m.size());
  for (size_t k = 0; k < m.size(); ++k) {
    u[k].re = saturate(m[k].re + round_shift(beta * d[k].re, 22), 16);
    u[k].im = saturate(m[k].im + round_shift(beta * d[k].im, 22), 16);
  }
  return u;
}

void admm_update(const CVec& x, int mod, CVec& lambda, CVec& d) {
  const int64_t box = admm_box(mod);
  for (size_t k = 0; k < x.size(); ++k) {
    const int64_t w[2] = {x[k].re + lambda[k].re, x[k].im + lambda[k].im};
    int64_t l[2], dd[2];
    for (int p = 0; p < 2; ++p) {
      const int64_t z = clip_box(w[p], box);
      l[p] = saturate(w[p] - z, 16);
      dd[p] = z - l[p];
    }
    lambda[k] = CInt{l[0], l[1]};
    d[k] = CInt{dd[0], dd[1]};
  }
}

CVec admm_final(const CVec& x, int mod) {
  const int64_t box = admm_box(mod);
  CVec out(x.size());
  for (size_t k = 0; k < x.size(); ++k) out[k] = CInt{clip_box(x[k].re, box), clip_box(x[k].im, box)};
  return out;
}

AdmmTrace admm_iterate(const Sizes& sz, const TileSet& t, const CVec& m, int64_t beta, int mod, int iterations) {
  const int n = sz.lay;
  AdmmTrace tr;
  tr.out.assign(n, CInt{});
  CVec lambda(n), d(n);
  for (int i = 1; i <= iterations; ++i) {
    tr.u.push_back(admm_penalty(m, d, beta));
    tr.x.push_back(tile_apply(sz, t, tr.u.back()));
    if (i == iterations) {
      tr.out = admm_final(tr.x.back(), mod);
      break;
    }
    admm_update(tr.x.back(), mod, lambda, d);
    tr.lambda.push_back(lambda);
    tr.d.push_back(d);
  }
  return tr;
}

CVec admm_detect(const Sizes& sz, const Record& r, const CVec& y, int mod, int iterations, int layers) {
  const Header h = header_unpack(sz, r.words.at(0));
  if (layers < 0) layers = h.layers;
  const CVec m = apply(sz, r, y, layers);
  return admm_iterate(sz, tile_set(sz, r), m, h.beta, mod, iterations).out;
}

}  // namespace mtr

#pragma once

#include <cstdint>
#include <vector>

#include "../../model/mtr_model.h"

// One ADMM batch as the reference model needs it: the tile coefficient set with its shift,
// the penalty and the matched-filter outputs of every vector.
struct AdmmRefBatch {
  int lay = 16;
  int layers = 16;
  int mod = 0;
  int iter = 1;
  uint32_t beta = 0;
  mtr::CMat a;  // lay x lay, entry (i, j) at i lay + j
  int tshift = 0;
  std::vector<mtr::CVec> mf;
};

// Final vectors of the batch from the bit-accurate model, false while the model has no ADMM part.
bool admm_reference(const AdmmRefBatch& batch, std::vector<mtr::CVec>& finals);

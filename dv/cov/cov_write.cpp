#include <cstdlib>

#include "verilated.h"
#include "verilated_cov.h"

extern "C" void mtr_cov_write() {
  const char* path = std::getenv("MTR_COV_FILE");
  VerilatedCovContext* cov = Verilated::threadContextp()->coveragep();
  if (path && *path) {
    cov->write(path);
  } else {
    cov->write();
  }
}

#ifdef MTR_COV_MODEL
#define MTR_COV_STR2(x) #x
#define MTR_COV_STR(x) MTR_COV_STR2(x)
#include MTR_COV_STR(MTR_COV_MODEL.h)

void std::default_delete<MTR_COV_MODEL>::operator()(MTR_COV_MODEL* model) const {
  mtr_cov_write();
  delete model;
}
#endif

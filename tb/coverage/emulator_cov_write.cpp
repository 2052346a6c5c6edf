// The deleter declared in emulator_cov_write.h: write the coverage data to the
// file of +verilator+coverage+file+ (or the default), then free the model.
#include "Vkudu_emulator.h"
#include "verilated_cov.h"

void std::default_delete<Vkudu_emulator>::operator()(Vkudu_emulator* model) const {
  model->contextp()->coveragep()->write();
  delete model;
}

// Coverage data of a coverage build (VM_COVERAGE): written at the end of a
// test's main and, when a watchdog or an RTL $fatal calls exit while the model
// is alive, from atexit. Without coverage both calls do nothing.
#pragma once

#include <cstdlib>

#include "verilated.h"
#if VM_COVERAGE
#include "verilated_cov.h"
#endif

namespace kudu_cov {

inline VerilatedContext*& armed_context() {
  static VerilatedContext* context = nullptr;
  return context;
}

// From here on an exit writes this context's coverage data.
inline void arm(VerilatedContext* context) {
#if VM_COVERAGE
  armed_context() = context;
  std::atexit([] {
    if (armed_context()) armed_context()->coveragep()->write();
  });
#else
  (void)context;
#endif
}

// Write now and disarm: the model is about to go.
inline void write() {
#if VM_COVERAGE
  if (armed_context()) armed_context()->coveragep()->write();
  armed_context() = nullptr;
#endif
}

}  // namespace kudu_cov

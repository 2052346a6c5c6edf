// Coverage builds of the emulator test only, force-included, until its main()
// writes its data like every other test: the model's deleter writes the data
// while the model's counters still exist (the test owns it by std::unique_ptr).
#pragma once
#include <memory>

class Vkudu_emulator;

namespace std {
template <>
struct default_delete<Vkudu_emulator> {
  void operator()(Vkudu_emulator* model) const;
};
}  // namespace std

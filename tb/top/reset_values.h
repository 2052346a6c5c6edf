// The output values of kudu_llrf that the specification fixes in reset (section 3, "Outputs in
// reset"), in groups, for every bench that drives kudu_tb_top: each check returns an empty string
// when its group holds its reset value, else what it shows. AXI payloads, BREADY and RREADY are
// free in reset and are not looked at.
#pragma once

#include <cstdint>
#include <string>
#include <vector>

#include "kudu_model.h"

namespace kudu_tb {

namespace reset_detail {
constexpr int kDataW = 18;
constexpr int kPhaseIdle = 0;  // kudu_pkg::PhIdle
inline std::string port(uint32_t value) { return std::to_string(kudu::sign_extend(value, kDataW)); }
}  // namespace reset_detail

// Idle, drive zero, no interrupt, no monitor strobe and no AXI request (sections 3 and 8.2).
template <class Top>
std::string control_reset_fault(const Top& top) {
  using reset_detail::port;
  if (top.dac_i_o == 0 && top.dac_q_o == 0 && !top.busy_o && top.phase_o == reset_detail::kPhaseIdle && !top.irq_o && !top.mon_valid_o &&
      !top.ar_valid_o && !top.aw_valid_o && !top.w_valid_o) {
    return "";
  }
  return "control outputs: phase " + std::to_string(top.phase_o) + ", busy " + std::to_string(top.busy_o) +
         ", irq " + std::to_string(top.irq_o) + ", mon_valid " + std::to_string(top.mon_valid_o) + ", ARVALID " +
         std::to_string(top.ar_valid_o) + ", AWVALID " + std::to_string(top.aw_valid_o) + ", WVALID " +
         std::to_string(top.w_valid_o) + ", dac " + port(top.dac_i_o) + "," + port(top.dac_q_o) +
         " (want idle, drive zero, all low)";
}

// The one-cycle strobes of the sample timer, the controller and the emulator.
template <class Top>
std::string strobe_reset_fault(const Top& top) {
  if (!top.adc_strobe_o && !top.dac_update_o && !top.emu_v_valid_o) return "";
  return "strobes: adc_strobe " + std::to_string(top.adc_strobe_o) + ", dac_update " +
         std::to_string(top.dac_update_o) + ", emu_v_valid " + std::to_string(top.emu_v_valid_o) + " (want low)";
}

// The emulator's IF sample and field: zero state (6.4), held until its first update (6.6).
template <class Top>
std::string emulator_reset_fault(const Top& top) {
  using reset_detail::port;
  if (top.emu_if_o == 0 && top.emu_v_i_o == 0 && top.emu_v_q_o == 0) return "";
  return "emulator outputs: emu_if " + port(top.emu_if_o) + ", emu_v " + port(top.emu_v_i_o) + "," +
         port(top.emu_v_q_o) + " (want zero)";
}

// Every field of status_o, written and wr_err included (5.4).
template <class Top>
std::string status_reset_fault(const Top& top) {
  std::string fields;
  auto field = [&fields](const char* name, uint64_t value) {
    if (value != 0) fields += std::string(" ") + name + "=" + std::to_string(value);
  };
  field("tag", top.status_tag_o);
  field("pulse_count", top.status_pulse_count_o);
  field("flags", top.status_flags_o);
  field("abort_index", top.status_abort_index_o);
  field("sat_count", top.status_sat_count_o);
  field("ignored_trigs", top.status_ignored_trigs_o);
  field("emu_sat_count", top.status_emu_sat_count_o);
  field("reserved", top.status_reserved_o);
  field("peak_drive_sq", top.status_peak_drive_sq_o);
  field("peak_field_sq", top.status_peak_field_sq_o);
  field("written", top.status_written_o);
  field("wr_err", top.status_wr_err_o);
  return fields.empty() ? "" : "status_o fields not zero:" + fields;
}

// The monitor payload, which changes only with mon_valid_o (6.9).
template <class Top>
std::string monitor_reset_fault(const Top& top) {
  using reset_detail::port;
  if (top.mon_u_i_o == 0 && top.mon_u_q_o == 0 && top.mon_v_i_o == 0 && top.mon_v_q_o == 0 && top.mon_index_o == 0 &&
      top.mon_phase_o == 0 && !top.mon_first_o && !top.mon_last_o) {
    return "";
  }
  return "monitor payload: u " + port(top.mon_u_i_o) + "," + port(top.mon_u_q_o) + ", v " + port(top.mon_v_i_o) +
         "," + port(top.mon_v_q_o) + ", index " + std::to_string(top.mon_index_o) + ", phase " +
         std::to_string(top.mon_phase_o) + ", first " + std::to_string(top.mon_first_o) + ", last " +
         std::to_string(top.mon_last_o) + " (want zero)";
}

// Every group that is not at its reset value, one text each.
template <class Top>
std::vector<std::string> reset_value_faults(const Top& top) {
  std::vector<std::string> faults;
  for (std::string fault : {control_reset_fault(top), strobe_reset_fault(top), emulator_reset_fault(top),
                            status_reset_fault(top), monitor_reset_fault(top)}) {
    if (!fault.empty()) faults.push_back(fault);
  }
  return faults;
}

}  // namespace kudu_tb

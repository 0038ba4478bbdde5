#include <cstdio>
#include <string>

#include "top_bench.h"

namespace prs_tb {

namespace {

// power-up from random flop contents, once per start: s_axis_tready is low while both resets are asserted, rises
// after the reset handshake and stays high while a chirp of beats streams in. The AXI valids, APB ready, interrupts
// and error pair are low while core_rst_n is asserted, from before the first clock edge on. CI takes
// 16 starts, the first 16 of the 64 of --opt all=1.
void ready_powerup_case(Bench &b) {
  Env &env = b.env;
  const unsigned starts = case_option("starts", case_option("all", 0) ? 64 : 16);
  unsigned high_in_reset = 0;
  unsigned core_high_in_reset = 0;
  unsigned never_rose = 0;
  unsigned fell = 0;
  unsigned lost = 0;
  std::string failing;

  FrameSamples chirp;
  chirp.resize(1, 128);
  for (unsigned n = 0; n < chirp.instants; ++n)
    for (unsigned rx = 0; rx < 16; ++rx) chirp.si(0, rx, n) = int16_t(n * 16 + rx);
  const std::vector<Beat> beats = frame_beats(chirp);

  for (unsigned start = 0; start < starts; ++start) {
    Env probe(env.rng());
    const auto core_outputs_high = [&] {
      const Vprs_top *top = probe.top;
      return !top->core_rst_n && (top->m_axi_awvalid || top->m_axi_wvalid || top->m_axi_arvalid || top->apb_pready ||
                                  top->irq_frame || top->irq_ring || top->irq_profile || top->irq_error ||
                                  top->err_minor || top->err_major);
    };
    bool high = probe.top->s_axis_tready;
    bool core_high = core_outputs_high();
    probe.core_hooks.push_back([&] {
      if ((!probe.top->ing_rst_n || !probe.top->core_rst_n) && probe.top->s_axis_tready) high = true;
      if (core_outputs_high()) core_high = true;
    });

    probe.reset_all();
    const bool rose = probe.run_until([&] { return probe.top->s_axis_tready != 0; }, 400);
    push_beats(probe.src, beats);
    probe.run_until([&] { return probe.src.queue.empty(); }, 4000);
    probe.run_core(200);

    const bool bad = high || core_high || !rose || probe.src.ready_drops != 0 || probe.src.accepted != beats.size();
    high_in_reset += high;
    core_high_in_reset += core_high;
    never_rose += !rose;
    fell += probe.src.ready_drops != 0;
    lost += probe.src.accepted != beats.size();
    if (bad) failing += " " + probe.failure_note.substr(5);
  }

  env.check(high_in_reset == 0, "s_axis_tready low while a reset is asserted, " +
                                    std::to_string(high_in_reset) + " of " + std::to_string(starts) + " starts high");
  env.check(core_high_in_reset == 0,
            "AXI valids, apb_pready, interrupts and error pair low while core_rst_n is asserted, " +
                std::to_string(core_high_in_reset) + " of " + std::to_string(starts) + " starts high");
  env.check(never_rose == 0, "s_axis_tready rose within 400 core cycles of the reset release, " +
                                 std::to_string(never_rose) + " of " + std::to_string(starts) + " starts did not");
  env.check(fell == 0, "s_axis_tready never fell after it rose, " + std::to_string(fell) + " of " +
                           std::to_string(starts) + " starts saw it fall");
  env.check(lost == 0, "every beat accepted, " + std::to_string(lost) + " of " + std::to_string(starts) +
                           " starts left beats waiting");
  if (!failing.empty()) std::printf("starts that failed, by seed:%s\n", failing.c_str());
}

}  // namespace

CaseRegistration powerup_registration("ready_powerup", ready_powerup_case, Layout(), 100000);

}  // namespace prs_tb

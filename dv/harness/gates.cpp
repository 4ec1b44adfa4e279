// Clock gates and ports of the instances under test_mode
#include "gates.h"

#include <algorithm>

#include "plane.h"
#ifndef GLC_NETLIST
#include "verilated_syms.h"
#endif

namespace glc {

const char* const kOutputGroupNames[kOutputGroups] = {"socket readies", "m_req", "m_snp", "m_rsp",
                                                      "m_dat0",         "m_dat1", "PHY",  "APB and irq"};

namespace {

template <typename T>
void mix(uint32_t& hash, const T& value) {
  const unsigned char* bytes = reinterpret_cast<const unsigned char*>(&value);
  for (size_t i = 0; i < sizeof(T); ++i) hash = (hash ^ bytes[i]) * 16777619u;
}

}  // namespace

OutputWords digestOutputs(const Vglc_top& t) {
  OutputWords words;
  words.fill(2166136261u);
  mix(words[0], t.s_req_ready);
  mix(words[0], t.s_snp_ready);
  mix(words[0], t.s_rsp_ready);
  mix(words[0], t.s_dat0_ready);
  mix(words[0], t.s_dat1_ready);

  mix(words[1], t.m_req_valid);
  mix(words[1], t.m_req_op);
  mix(words[1], t.m_req_addr);
  mix(words[1], t.m_req_tag);

  mix(words[2], t.m_snp_valid);
  mix(words[2], t.m_snp_op);
  mix(words[2], t.m_snp_addr);
  mix(words[2], t.m_snp_tag);

  mix(words[3], t.m_rsp_valid);
  mix(words[3], t.m_rsp_op);
  mix(words[3], t.m_rsp_tag);

  mix(words[4], t.m_dat0_valid);
  mix(words[4], t.m_dat0_kind);
  mix(words[4], t.m_dat0_tag);
  mix(words[4], t.m_dat0_beat);
  mix(words[4], t.m_dat0_data);

  mix(words[5], t.m_dat1_valid);
  mix(words[5], t.m_dat1_kind);
  mix(words[5], t.m_dat1_tag);
  mix(words[5], t.m_dat1_beat);
  mix(words[5], t.m_dat1_data);

  mix(words[6], t.phy_tx_valid);
  mix(words[6], t.phy_tx_flit);
  mix(words[6], t.phy_sleep);
  mix(words[6], t.phy_wake_out);

  mix(words[7], t.s_apb_prdata);
  mix(words[7], t.s_apb_pready);
  mix(words[7], t.s_apb_pslverr);
  mix(words[7], t.irq);
  return words;
}

bool GateProbe::attach(VerilatedContext& context, const std::string& instance, std::string* error) {
  gates_.clear();
#ifdef GLC_NETLIST
  (void)context;
  *error = instance + ": a netlist build has no symbol table";
  return false;
#else
  std::string prefix = instance + ".";
  for (const auto& scope : *context.scopeNameMap()) {
    const std::string& name = scope.first;
    if (name.compare(0, prefix.size(), prefix) != 0) continue;
    const VerilatedVar* latch = scope.second->varFind("en_latch");
    if (!latch) continue;
    const VerilatedVar* enable = scope.second->varFind("en");
    if (!enable) {
      *error = name + " has a gate latch but no enable in the symbol table";
      return false;
    }
    Gate gate;
    gate.name = name.substr(prefix.size());
    gate.enable = static_cast<const uint8_t*>(enable->datap());
    gate.latch = static_cast<const uint8_t*>(latch->datap());
    gates_.push_back(gate);
  }
  std::sort(gates_.begin(), gates_.end(), [](const Gate& a, const Gate& b) { return a.name < b.name; });
  if (count() != kClockGates) {
    *error = instance + " shows " + std::to_string(count()) + " clock gates in the symbol table, not " +
             std::to_string(kClockGates);
    return false;
  }
  return true;
#endif
}

TestModeCheck::TestModeCheck(Plane& plane, OutputTrace& trace)
    : plane_(plane), trace_(trace), high_(plane.config().testMode) {
  probes_.assign(plane.sockets(), GateProbe());
  closed_.assign(plane.sockets(), std::vector<uint64_t>(kClockGates, 0));
  firstDiffer_.assign(plane.sockets(), {});
  differCycles_.assign(plane.sockets(), 0);
  for (int i = 0; i < plane.sockets(); ++i) {
    std::string error;
    if (!probes_[i].attach(*plane.top(i).contextp(), "socket" + std::to_string(i), &error)) {
      plane.errors().report(0, "test mode: %s", error.c_str());
      probes_.clear();
      break;
    }
  }
  if (!high_) {
    trace_ = OutputTrace();
    trace_.words.assign(plane.sockets(), {});
  }
  plane.onSample([this] { sample(); });
}

void TestModeCheck::sample() {
  if (finished_) return;
  for (int i = 0; i < static_cast<int>(probes_.size()); ++i) {
    const GateProbe& probe = probes_[i];
    for (int gate = 0; gate < probe.count(); ++gate) {
      bool enable = probe.enable(gate), open = probe.open(gate);
      if (!enable) ++closed_[i][gate];
      bool fault = high_ ? !open : open != enable;
      if (fault && ++gateFaults_ <= 5) {
        plane_.errors().report(plane_.cycle(), "socket %d: clock gate %s is %s with its enable %s and test_mode %s", i,
                               probe.name(gate).c_str(), open ? "open" : "closed", enable ? "high" : "low",
                               high_ ? "high" : "low");
      }
    }
  }

  // Ports, against the run with test_mode low
  if (!high_) {
    trace_.cycles.push_back(plane_.cycle());
    for (int i = 0; i < plane_.sockets(); ++i) trace_.words[i].push_back(digestOutputs(plane_.top(i)));
    ++samples_;
    return;
  }
  uint64_t index = samples_++;
  if (index >= trace_.cycles.size() || trace_.cycles[index] != plane_.cycle()) {
    if (!misaligned_) {
      misaligned_ = true;
      plane_.errors().report(plane_.cycle(), "test mode: the run with test_mode low had no cycle %llu outside reset "
                             "at this point", (unsigned long long)plane_.cycle());
    }
    return;
  }

  // A difference is kept and reported at the end, so that the run and all
  // of its other checks go on
  for (int i = 0; i < plane_.sockets(); ++i) {
    OutputWords words = digestOutputs(plane_.top(i));
    bool differs = false;
    for (int group = 0; group < kOutputGroups; ++group) {
      if (words[group] == trace_.words[i][index][group]) continue;
      differs = true;
      if (!firstDiffer_[i][group]) firstDiffer_[i][group] = plane_.cycle();
    }
    differCycles_[i] += differs;
  }
}

void TestModeCheck::finish() {
  finished_ = true;
  if (!high_) {
    trace_.filled = true;
    std::printf("test mode: ports of %llu cycles recorded with test_mode low\n", (unsigned long long)samples_);
    return;
  }
  if (!misaligned_ && samples_ != trace_.cycles.size()) {
    plane_.errors().report(plane_.cycle(), "test mode: %llu cycles outside reset against %llu with test_mode low",
                           (unsigned long long)samples_, (unsigned long long)trace_.cycles.size());
  }

  // Ports
  uint64_t differing = 0;
  for (int i = 0; i < plane_.sockets(); ++i) {
    differing += differCycles_[i];
    for (int group = 0; group < kOutputGroups; ++group) {
      if (!firstDiffer_[i][group]) continue;
      plane_.errors().report(firstDiffer_[i][group], "socket %d: %s ports differ from the run with test_mode low "
                             "from this cycle on (%llu cycles with a difference at this socket)", i,
                             kOutputGroupNames[group], (unsigned long long)differCycles_[i]);
    }
  }

  // Gates
  if (probes_.empty()) return;
  uint64_t fewest = UINT64_MAX, total = 0;
  for (int i = 0; i < static_cast<int>(probes_.size()); ++i) {
    for (int gate = 0; gate < probes_[i].count(); ++gate) {
      uint64_t cycles = closed_[i][gate];
      total += cycles;
      if (cycles < fewest) fewest = cycles;
      if (cycles < kIdleStretch) {
        plane_.errors().report(plane_.cycle(), "socket %d: clock gate %s had its enable low in only %llu cycles, "
                               "fewer than %llu", i, probes_[i].name(gate).c_str(), (unsigned long long)cycles,
                               (unsigned long long)kIdleStretch);
      }
    }
  }
  std::printf("test mode: %d clock gates per instance, %s in the %llu gate cycles with the enable low (fewest %llu "
              "for one gate); ports %s the run with test_mode low in %llu of %llu instance cycles\n",
              kClockGates, gateFaults_ ? "NOT always open" : "open", (unsigned long long)total,
              (unsigned long long)fewest, differing ? "differ from" : "equal to",
              (unsigned long long)(differing ? differing : samples_ * plane_.sockets()),
              (unsigned long long)(samples_ * plane_.sockets()));
}

}  // namespace glc

// Functional coverage counters
#pragma once

#include <cstdint>
#include <cstdio>
#include <cstring>
#include <functional>
#include <map>
#include <string>
#include <vector>

#include "verilated.h"

namespace fcov {

// Event kinds of the probes in tb_cov_seq_probe.sv and tb_cov_core_probe.sv
enum Event {
  EvState = 0,
  EvClose,
  EvCandidate,
  EvHeader,
  EvSoftReset,
  EvCommit,
  EvAdjust,
  EvSaturated,
  EvDetectorCoarse,
  EvRefresh
};

// Places of a closed packet beyond the receiver states
constexpr int PlaceWaiting = 8;
constexpr int PlaceBackEnd = 9;

constexpr int NumReceivers = 4;
constexpr int StateAcquire = 2;
constexpr int StateTrack = 4;

// Abort causes and the places where the interface specification lets each one close a packet
struct AbortBin {
  int cause;
  const char* cause_name;
  std::vector<int> places;
};

inline const std::vector<AbortBin>& abort_bins() {
  static const std::vector<AbortBin> bins = {
      {1, "NOT_CONFIRMED", {2}},
      {2, "NO_LTS", {2}},
      {3, "PREEMPTED", {2, 3, 4, PlaceWaiting}},
      {4, "HEADER_ERROR", {4, PlaceWaiting}},
      {5, "HEADER_TIMEOUT", {4, PlaceWaiting}},
      {6, "BAD_LENGTH", {4, PlaceWaiting}},
      {7, "OVERRUN", {2, 3, 4}},
      {8, "INPUT_STALL", {2, 3, 4}},
      {9, "HOST_ABORT", {2, 3, 4, PlaceWaiting, PlaceBackEnd}},
  };
  return bins;
}

inline const char* place_name(int place) {
  switch (place) {
    case 2: return "ACQUIRE";
    case 3: return "TRAIN";
    case 4: return "TRACK";
    case PlaceWaiting: return "waiting behind the front";
    case PlaceBackEnd: return "back end after the front";
    default: return "other";
  }
}

class Coverage {
 public:
  Coverage() {
    // Declare every bin, so that empty ones are printed
    for (int n = 128; n <= 1024; n *= 2)
      for (const char* cp : {"CP = 8", "8 < CP < N/4", "CP = N/4"})
        add("end record, N = " + std::to_string(n) + ", " + cp);
    for (const AbortBin& bin : abort_bins())
      for (int place : bin.places) add(abort_name(bin.cause_name, place));
    for (const char* name :
         {"abort outside the specified causes and places", "window adjust late (slip)", "window adjust early (insert)",
          "output stall during a tone", "output stall during a closing record", "gain step up",
          "gain step down", "saturated input sample", "header result early (before the last header symbol)",
          "header result late (equalizer waiting)", "header result of a packet waiting behind a newer one",
          "header result lost (HEADER_TIMEOUT)", "header result discarded (no packet waits for it)",
          "preemption confirmed", "preemption failed",
          "commit on one receiver while another has a packet at the front",
          "commit changing N or CP while another receiver has a packet at the front",
          "soft reset with a packet open", "soft reset with no packet open",
          "rst_n with a packet at the front of a receiver"})
      add(name);
  }

  void hit(const std::string& name) {
    auto it = counts_.find(name);
    if (it == counts_.end()) {
      order_.push_back(name);
      counts_[name] = 1;
    } else {
      ++it->second;
    }
  }

  // A run can watch every probe event
  std::function<void(int rx, int kind, int a, int b)> listener;

  // Events from the probes. The random state before the first reset is ignored, as the harness does for
  // assertions.
  void event(const char* scope, int kind, int a, int b) {
    if (!Verilated::threadContextp()->assertOn()) return;
    const int rx = receiver(scope);
    if (listener) listener(rx, kind, a, b);
    switch (kind) {
      case EvState:
        state_[rx] = a;
        break;
      case EvClose: {
        const int place = b >> 16;
        if (a == 0) {
          end_record(b >> 12 & 3, b & 0x1FF);
        } else {
          bool known = false;
          for (const AbortBin& bin : abort_bins())
            for (int p : bin.places)
              if (bin.cause == a && p == place) {
                hit(abort_name(bin.cause_name, place));
                known = true;
              }
          std::printf("[%10llu] coverage: rx%d closes a packet with cause %d in %s\n",
                      (unsigned long long)(Verilated::threadContextp()->time() / 2), rx, a, place_name(place));
          if (!known) hit("abort outside the specified causes and places");
          if (a == 5) hit("header result lost (HEADER_TIMEOUT)");
        }
        break;
      }
      case EvCandidate:
        hit(a ? "preemption confirmed" : "preemption failed");
        break;
      case EvHeader: {
        static const char* names[] = {"header result early (before the last header symbol)",
                                      "header result late (equalizer waiting)",
                                      "header result of a packet waiting behind a newer one",
                                      "header result discarded (no packet waits for it)"};
        if (a >= 0 && a < 4) hit(names[a]);
        break;
      }
      case EvSoftReset:
        hit(a ? "soft reset with a packet open" : "soft reset with no packet open");
        break;
      case EvCommit:
        if (other_receiving(rx)) {
          hit("commit on one receiver while another has a packet at the front");
          if (a != b) hit("commit changing N or CP while another receiver has a packet at the front");
        }
        break;
      case EvAdjust:
        hit(a ? "window adjust late (slip)" : "window adjust early (insert)");
        break;
      case EvSaturated:
        hit("saturated input sample");
        break;
      case EvDetectorCoarse:
      case EvRefresh:
        break;
      default:
        std::printf("coverage: unknown event %d from %s\n", kind, scope);
    }
  }

  // Events seen by the harness
  void output_stall(bool record) { hit(record ? "output stall during a closing record" : "output stall during a tone"); }
  void gain_step(int step) {
    if (step > 0) hit("gain step up");
    if (step < 0) hit("gain step down");
  }
  void reset_asserted() {
    for (int r = 0; r < NumReceivers; ++r)
      if (state_[r] >= StateAcquire && state_[r] <= StateTrack) {
        hit("rst_n with a packet at the front of a receiver");
        break;
      }
    for (int& state : state_) state = 0;
  }

  // Every bin with its count, one per line
  void write(const char* path) const {
    FILE* out = std::fopen(path, "w");
    if (out == nullptr) return;
    for (const std::string& name : order_) std::fprintf(out, "%s %llu\n", name.c_str(), (unsigned long long)counts_.at(name));
    std::fclose(out);
  }

 private:
  std::vector<std::string> order_;
  std::map<std::string, uint64_t> counts_;
  int state_[NumReceivers] = {};

  void add(const std::string& name) {
    if (counts_.count(name)) return;
    order_.push_back(name);
    counts_[name] = 0;
  }

  static std::string abort_name(const char* cause, int place) {
    return std::string("abort ") + cause + " in " + place_name(place);
  }

  // Receiver index from the probe's hierarchical name
  static int receiver(const char* scope) {
    const char* at = std::strstr(scope, "g_rx[");
    if (at == nullptr) return 0;
    const int rx = at[5] - '0';
    return rx >= 0 && rx < NumReceivers ? rx : 0;
  }

  bool other_receiving(int rx) const {
    for (int r = 0; r < NumReceivers; ++r)
      if (r != rx && state_[r] >= StateAcquire && state_[r] <= StateTrack) return true;
    return false;
  }

  void end_record(int size, int cp) {
    const int n = 128 << size;
    const char* cp_class = cp == 8 ? "CP = 8" : cp == n / 4 ? "CP = N/4" : (cp > 8 && cp < n / 4) ? "8 < CP < N/4" : "CP outside 8 to N/4";
    hit("end record, N = " + std::to_string(n) + ", " + cp_class);
  }
};

inline Coverage& coverage() {
  static Coverage instance;
  return instance;
}

}  // namespace fcov

// Called by the probes
extern "C" void mgo_cov_event(const char* scope, int kind, int a, int b) { fcov::coverage().event(scope, kind, a, b); }

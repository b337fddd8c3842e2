// APB4 master with random idle cycles between transfers
#pragma once

#include <cstdint>

#include "rng.h"

namespace mcq {

struct ApbPins {
    uint32_t paddr = 0;
    bool psel = false;
    bool penable = false;
    bool pwrite = false;
    uint32_t pwdata = 0;
    uint32_t pstrb = 0;
    uint32_t pprot = 0;
};

class ApbDriver {
public:
    explicit ApbDriver(uint64_t seed) : rng_(seed) {}

    double idle_chance = 0.3;
    int max_idle = 3;
    bool scramble_low_bits = false;

    void start(uint32_t addr, bool write, uint32_t data, uint32_t strb = 0xF) {
        addr_ = addr;
        write_ = write;
        wdata_ = data;
        strb_ = strb;
        idle_left_ = rng_.chance(idle_chance) ? rng_.range(1, max_idle) : 0;
        // Everything the master drives stays put for the whole transfer
        prot_ = static_cast<uint32_t>(rng_.range(0, 7));
        noise_ = static_cast<uint32_t>(rng_.next());
        low_bits_ = scramble_low_bits ? static_cast<uint32_t>(rng_.range(0, 3)) : 0;
        state_ = State::waiting;
        done_ = false;
    }

    bool busy() const { return state_ != State::idle; }
    bool done() const { return done_; }
    uint32_t rdata() const { return rdata_; }
    bool error() const { return error_; }
    int wait_states() const { return wait_states_; }

    // Pins of the last cycle, driven and seen
    const ApbPins& driven() const { return driven_; }
    bool seen_pready() const { return seen_pready_; }
    bool seen_pslverr() const { return seen_pslverr_; }

    ApbPins drive() {
        driven_ = next_pins();
        return driven_;
    }

    void observe(bool pready, uint32_t prdata, bool pslverr) {
        seen_pready_ = pready;
        seen_pslverr_ = pslverr;
        if (state_ == State::setup) {
            state_ = State::access;
        } else if (state_ == State::access) {
            if (!pready) {
                ++wait_states_;
                return;
            }
            rdata_ = prdata;
            error_ = pslverr;
            done_ = true;
            state_ = State::idle;
        }
    }

private:
    enum class State { idle, waiting, setup, access };

    ApbPins next_pins() {
        ApbPins pins;
        if (state_ == State::waiting) {
            if (idle_left_ > 0) {
                --idle_left_;
                return pins;
            }
            state_ = State::setup;
            wait_states_ = 0;
        }
        if (state_ == State::idle) return pins;
        pins.psel = true;
        pins.penable = state_ == State::access;
        pins.paddr = (addr_ & 0xFFFC) | low_bits_;
        pins.pwrite = write_;
        pins.pwdata = write_ ? wdata_ : noise_;
        pins.pstrb = write_ ? strb_ : 0;
        pins.pprot = prot_;
        return pins;
    }

    Rng rng_;
    State state_ = State::idle;
    uint32_t addr_ = 0;
    bool write_ = false;
    uint32_t wdata_ = 0;
    uint32_t strb_ = 0xF;
    int idle_left_ = 0;
    bool done_ = false;
    uint32_t rdata_ = 0;
    bool error_ = false;
    int wait_states_ = 0;
    uint32_t prot_ = 0;
    uint32_t noise_ = 0;
    uint32_t low_bits_ = 0;
    ApbPins driven_;
    bool seen_pready_ = false;
    bool seen_pslverr_ = false;
};

}  // namespace mcq

#include "scoreboard.h"

#include <sstream>

namespace mcq {

Scoreboard::Scoreboard(int ports, ErrorSink errors)
    : missing(ports), flushed(ports), delivered(ports), ports_(ports), errors_(std::move(errors)) {
    for (auto& row : missing) row.fill(0);
    for (auto& row : flushed) row.fill(0);
    for (auto& row : delivered) row.fill(0);
}

void Scoreboard::expect(const Expected& cell) {
    const uint64_t flow = flow_key(cell.src, cell.dest, cell.cls);
    flows_[flow].push_back(cell);
    index_[index_key(cell.key, cell.dest)] = flow;
    if (cell.mcast) {
        ++mcast_expected;
        McastCopies& copies = mcast_[cell.key];
        copies.flushed = cell.flushed;
        if (copies.expected++ == 0) ++mcast_cells;
    }
    if (on_expect) on_expect(cell);
}

void Scoreboard::note_drop(uint64_t key, const char* reason) { dropped_[key] = reason; }

void Scoreboard::retire_missing(Expected& cell) {
    index_.erase(index_key(cell.key, cell.dest));
    if (cell.loose) {
        ++loose_lost;
        if (on_loose_lost) on_loose_lost(cell);
        return;
    }
    if (cell.mcast) {
        McastCopies& copies = mcast_[cell.key];
        ++copies.missing;
        if (cell.lossy && copies.delivered > 0) {
            std::ostringstream msg;
            msg << "multicast cell input " << cell.src << " seq " << (cell.key & 0xffffffffu) << ": copy for output "
                << cell.dest << " lost or overtaken after " << copies.delivered << " of " << copies.expected
                << " copies were delivered";
            errors_(msg.str());
        }
        // A lossy multicast cell refused by admission is one congestion drop
        if (cell.lossy && copies.missing == copies.expected) ++missing[cell.src][cell.cls];
        mcast_settle(cell.key);
        if (cell.lossy) return;
    } else if (cell.lossy) {
        ++missing[cell.src][cell.cls];
        return;
    }
    std::ostringstream msg;
    msg << "lossless " << (cell.mcast ? "multicast copy" : "cell") << " lost or overtaken: input " << cell.src << " seq " << (cell.key & 0xffffffffu) << " output "
        << cell.dest << " class " << cell.cls << " (arrived cycle " << cell.arrival << ")";
    errors_(msg.str());
}

void Scoreboard::deliver(const ReceivedCell& rx) {
    const HeaderView header = parse_header(rx.words);
    const uint64_t key = cell_key(header.src, header.seq);
    std::ostringstream where;
    where << "output " << rx.port << " cycle " << rx.first_cycle << ": cell input " << header.src << " seq "
          << header.seq;

    ++delivered[rx.port][rx.vc & 7];
    ++total_delivered;

    auto found = index_.find(index_key(key, rx.port));
    if (found == index_.end()) {
        auto drop = dropped_.find(key);
        if (drop != dropped_.end())
            errors_(where.str() + " was expected to be dropped (" + drop->second + ")");
        else
            errors_(where.str() + " is unexpected here (duplicate, misrouted or corrupted header)");
        return;
    }

    auto& flow = flows_[found->second];
    while (!flow.empty() && flow.front().key != key) {
        retire_missing(flow.front());
        flow.pop_front();
    }
    Expected cell = flow.front();
    flow.pop_front();
    index_.erase(found);

    if (cell.words != rx.words) {
        int word = 0;
        while (cell.words[word] == rx.words[word]) ++word;
        std::ostringstream msg;
        msg << where.str() << " corrupted: beat " << word / kBeatWords << " word " << word % kBeatWords << " expected 0x"
            << std::hex << cell.words[word] << " seen 0x" << rx.words[word];
        errors_(msg.str());
    }
    if (rx.vc != cell.cls) {
        std::ostringstream msg;
        msg << where.str() << " tx_vc " << rx.vc << " but class " << cell.cls;
        errors_(msg.str());
    }
    if (cell.mcast) {
        ++mcast_delivered;
        McastCopies& copies = mcast_[key];
        // An admitted cell drops its copies for ports that were down
        if (copies.delivered++ == 0) flushed[cell.src][cell.cls] += static_cast<uint64_t>(copies.flushed);
        if (copies.missing > 0 && !cell.loose) {
            std::ostringstream msg;
            msg << where.str() << ": multicast copy delivered after " << copies.missing
                << " other copies were taken as lost";
            errors_(msg.str());
        }
        mcast_settle(key);
    }
    if (cell.loose) ++loose_delivered;
    if (on_delivered) on_delivered(cell, rx.first_cycle);
}

void Scoreboard::mcast_settle(uint64_t key) {
    auto found = mcast_.find(key);
    if (found != mcast_.end() && found->second.delivered + found->second.missing >= found->second.expected)
        mcast_.erase(found);
}

void Scoreboard::loosen_pending() {
    for (auto& flow : flows_)
        for (auto& cell : flow.second) cell.loose = true;
}

void Scoreboard::loosen_pending_if(const std::function<bool(const Expected&)>& match) {
    for (auto& flow : flows_)
        for (auto& cell : flow.second)
            if (match(cell)) cell.loose = true;
}

std::vector<Expected> Scoreboard::drop_pending_if(const std::function<bool(const Expected&)>& match,
                                                 const char* reason) {
    std::vector<Expected> removed;
    for (auto& flow : flows_) {
        auto& cells = flow.second;
        for (auto it = cells.begin(); it != cells.end();) {
            if (!match(*it)) {
                ++it;
                continue;
            }
            index_.erase(index_key(it->key, it->dest));
            dropped_[it->key] = reason;
            removed.push_back(*it);
            it = cells.erase(it);
        }
    }
    return removed;
}

uint64_t Scoreboard::pending_strict() const {
    uint64_t n = 0;
    for (const auto& flow : flows_)
        for (const auto& cell : flow.second) n += !cell.loose && !cell.lossy;
    return n;
}

std::string Scoreboard::pending_summary(size_t max_flows) const {
    std::ostringstream text;
    size_t shown = 0;
    for (const auto& flow : flows_) {
        if (flow.second.empty()) continue;
        if (shown++ == max_flows) {
            text << " ...";
            break;
        }
        const Expected& head = flow.second.front();
        text << " [" << head.src << "->" << head.dest << " class " << head.cls << ": " << flow.second.size()
             << " cells, oldest seq " << (head.key & 0xffffffffu) << " arrived " << head.arrival << "]";
    }
    return text.str();
}

void Scoreboard::reset_counts() {
    for (auto& row : missing) row.fill(0);
    for (auto& row : flushed) row.fill(0);
    for (auto& row : delivered) row.fill(0);
}

void Scoreboard::finish() {
    for (auto& flow : flows_) {
        for (auto& cell : flow.second) retire_missing(cell);
        flow.second.clear();
    }
}

}  // namespace mcq

// Reference extended Hamming code, written from the code layout of the
// SECDED encoder: data bits first, then the check bits, then overall parity.
#pragma once

#include <cstdint>
#include <vector>

class SecdedRef {
  public:
    explicit SecdedRef(int data_width) : data_w(data_width) {
        check_w = 0;
        while ((1 << check_w) < data_w + check_w + 1) check_w++;
        code_w = data_w + check_w + 1;

        // Data takes the Hamming positions that are not powers of two
        int position = 2;
        for (int i = 0; i < data_w; i++) {
            do {
                position++;
            } while ((position & (position - 1)) == 0);
            data_position.push_back(position);
        }
    }

    // Returns the code word as a bit vector, index 0 first
    std::vector<bool> encode(const std::vector<bool>& data) const {
        const int last = data_w + check_w;
        std::vector<bool> word(last + 1, false);
        for (int i = 0; i < data_w; i++) word[data_position[i]] = data[i];

        // Each parity position makes the XOR over its group even
        for (int k = 0; k < check_w; k++) {
            const int parity_position = 1 << k;
            bool parity = false;
            for (int p = 1; p <= last; p++) {
                if (p != parity_position && (p & parity_position)) parity = parity != word[p];
            }
            word[parity_position] = parity;
        }

        std::vector<bool> code(code_w, false);
        for (int i = 0; i < data_w; i++) code[i] = data[i];
        for (int k = 0; k < check_w; k++) code[data_w + k] = word[1 << k];
        bool overall = false;
        for (int b = 0; b < code_w - 1; b++) overall = overall != code[b];
        code[code_w - 1] = overall;
        return code;
    }

    int data_w;
    int check_w;
    int code_w;

  private:
    std::vector<int> data_position;
};

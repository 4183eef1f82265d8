#include <string.h>

#include "bfec_internal.h"
#include "bfec_model.h"

#define Z 32
#define CIRCS 8
#define SLOTS 17
#define POST_MAX 127
#define MAG_MAX 31
#define ITERATIONS 3

static const int shift_a[CIRCS] = {12, 31, 6, 24, 18, 31, 1, 20};
static const int shift_d[CIRCS] = {9, 11, 13, 15, 5, 3, 7, 1};

/* Variable of check i, slot s: information bit k (0..255) or 256 + parity index. */
static int check_var[Z][SLOTS];
static int table_ready;

static int info_index(int circ, int offset)
{
    return (offset / 16) * 128 + (offset % 16) * CIRCS + circ;
}

__attribute__((constructor)) static void ldpc_init(void)
{
    if (table_ready)
        return;
    for (int i = 0; i < Z; i++) {
        for (int q = 0; q < CIRCS; q++) {
            check_var[i][2 * q] = info_index(q, (i + shift_a[q]) % Z);
            check_var[i][2 * q + 1] = info_index(q, (i + shift_a[q] + shift_d[q]) % Z);
        }
        check_var[i][16] = BFEC_INNER_K + i;
    }
    table_ready = 1;
}

static int var_line(int v)
{
    return v < BFEC_INNER_K ? ldpc_info_line(v) : 128 + (v - BFEC_INNER_K);
}

int bfec_ldpc_check_var(int check, int slot)
{
    ldpc_init();
    return check_var[check][slot];
}

int bfec_ldpc_var_line(int v)
{
    return var_line(v);
}

void bfec_ldpc_encode(const unsigned char *info, unsigned char *line)
{
    ldpc_init();
    for (int k = 0; k < BFEC_INNER_K; k++)
        line[ldpc_info_line(k)] = info[k] & 1;
    for (int i = 0; i < Z; i++) {
        unsigned char parity = 0;
        for (int s = 0; s < 16; s++)
            parity ^= info[check_var[i][s]] & 1;
        line[128 + i] = parity;
    }
}

/* Checks (0..32) that the hard decisions of an LLR vector leave unsatisfied. */
int bfec_ldpc_unsat(const signed char *llr)
{
    ldpc_init();
    int unsat = 0;
    for (int i = 0; i < Z; i++) {
        int parity = 0;
        for (int s = 0; s < SLOTS; s++)
            parity ^= llr[var_line(check_var[i][s])] < 0;
        unsat += parity;
    }
    return unsat;
}

static int sat_post(int x)
{
    return x > POST_MAX ? POST_MAX : (x < -POST_MAX ? -POST_MAX : x);
}

void bfec_ldpc_decode(const signed char *llr, signed char *post, unsigned char *ch_sign, int *unsat)
{
    int p[BFEC_INNER_N];
    int r_msg[Z][SLOTS];

    ldpc_init();
    memset(r_msg, 0, sizeof(r_msg));
    for (int v = 0; v < BFEC_INNER_N; v++)
        p[v] = llr[var_line(v)];

    for (int iter = 0; iter < ITERATIONS; iter++) {
        for (int layer = 0; layer < 2; layer++) {
            for (int i = layer; i < Z; i += 2) {
                int q[SLOTS];
                int min1 = MAG_MAX + 1;
                int min2 = MAG_MAX + 1;
                int idx = 0;
                int parity = 0;

                for (int s = 0; s < SLOTS; s++) {
                    q[s] = sat_post(p[check_var[i][s]] - r_msg[i][s]);
                    int mag = q[s] < 0 ? -q[s] : q[s];
                    if (mag > MAG_MAX)
                        mag = MAG_MAX;
                    if (mag < min1) {
                        min2 = min1;
                        min1 = mag;
                        idx = s;
                    } else if (mag < min2) {
                        min2 = mag;
                    }
                    parity ^= q[s] < 0;
                }

                for (int s = 0; s < SLOTS; s++) {
                    int n = s == idx ? min2 : min1;
                    int mag = n - (n >> 2);
                    int sign = parity ^ (q[s] < 0);
                    r_msg[i][s] = sign ? -mag : mag;
                    p[check_var[i][s]] = sat_post(q[s] + r_msg[i][s]);
                }
            }
        }
    }

    for (int k = 0; k < BFEC_INNER_K; k++) {
        post[k] = (signed char)p[k];
        ch_sign[k] = llr[ldpc_info_line(k)] < 0;
    }
    *unsat = bfec_ldpc_unsat(llr);
}

#include <math.h>
#include <string.h>

#include "bfec_internal.h"
#include "bfec_model.h"

#define Z 32
#define SLOTS 17
#define ITERATIONS 3

/* Layered min-sum without quantization or saturation, normalized by 0.75. */
void bfec_ldpc_decode_float(const double *llr, double *post, unsigned char *ch_sign, int *unsat)
{
    double p[BFEC_INNER_N];
    double r_msg[Z][SLOTS];
    signed char hard[BFEC_INNER_N];

    memset(r_msg, 0, sizeof(r_msg));
    for (int v = 0; v < BFEC_INNER_N; v++)
        p[v] = llr[bfec_ldpc_var_line(v)];

    for (int iter = 0; iter < ITERATIONS; iter++) {
        for (int layer = 0; layer < 2; layer++) {
            for (int i = layer; i < Z; i += 2) {
                double q[SLOTS];
                double min1 = HUGE_VAL;
                double min2 = HUGE_VAL;
                int idx = 0;
                int parity = 0;

                for (int s = 0; s < SLOTS; s++) {
                    q[s] = p[bfec_ldpc_check_var(i, s)] - r_msg[i][s];
                    double mag = fabs(q[s]);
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
                    double mag = 0.75 * (s == idx ? min2 : min1);
                    r_msg[i][s] = parity ^ (q[s] < 0) ? -mag : mag;
                    p[bfec_ldpc_check_var(i, s)] = q[s] + r_msg[i][s];
                }
            }
        }
    }

    for (int k = 0; k < BFEC_INNER_K; k++) {
        post[k] = p[k];
        ch_sign[k] = llr[ldpc_info_line(k)] < 0;
    }
    for (int n = 0; n < BFEC_INNER_N; n++)
        hard[n] = llr[n] < 0 ? -1 : 1;
    *unsat = bfec_ldpc_unsat(hard);
}

/* Floating-point inner decoding of one aligned frame, LLRs in quantizer steps. */
void bfec_rx_decode_frame_float(bfec_rx_t *rx, const double *llr, int sos, bfec_soft_frame_t *f)
{
    double post[BFEC_INNER_K];
    unsigned char ch_sign[BFEC_INNER_K];
    double threshold = bfec_rx_rel_thresh(rx);

    f->sos = sos;
    f->seq = bfec_rx_next_seq(rx);
    f->inner_corr = 0;
    memset(f->hard, 0, sizeof(f->hard));
    for (int c = 0; c < 1024; c++) {
        int unsat;
        int base = BFEC_COLS * (c / 2) + 256 * (c % 2);
        unsigned char sat[BFEC_INNER_N];
        bfec_ldpc_decode_float(llr + BFEC_INNER_N * c, post, ch_sign, &unsat);
        f->unsat[c] = (unsigned char)unsat;
        for (int n = 0; n < BFEC_INNER_N; n++)
            sat[n] = fabs(llr[BFEC_INNER_N * c + n]) >= BFEC_SAT_LLR - 0.5;
        bfec_burst_runs(sat, &f->sat_run[c], &f->sat_head[c], &f->sat_tail[c]);
        for (int k = 0; k < BFEC_INNER_K; k++) {
            int hard = post[k] < 0;
            f->hard[base + k] = (unsigned char)hard;
            f->strong[base + k] = fabs(post[k]) >= threshold;
            f->inner_corr += hard != ch_sign[k];
        }
    }
}

#include <math.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "bfec_internal.h"
#include "bfec_model.h"

#define CHECK_PRINT_LIMIT 20
#include "bfec_check.h"

static bfec_rng_t rng;

static int rand_below(int n)
{
    return (int)(bfec_rng_next(&rng) % (uint64_t)n);
}

/* Distinct random positions in 0..n-1, ascending. */
static void rand_positions(int *pos, int count, int n)
{
    for (int i = 0; i < count; i++) {
        int again;
        do {
            pos[i] = rand_below(n);
            again = 0;
            for (int j = 0; j < i; j++)
                again |= pos[j] == pos[i];
        } while (again);
    }
    for (int i = 1; i < count; i++)
        for (int j = i; j > 0 && pos[j - 1] > pos[j]; j--) {
            int t = pos[j];
            pos[j] = pos[j - 1];
            pos[j - 1] = t;
        }
}

/* GF(2) POLYNOMIALS, bit d = coefficient of x^d */

/* x^n mod g, g of degree below 64 */
static uint64_t x_pow_mod(long n, uint64_t g, int deg)
{
    uint64_t r = 1;
    for (long i = 0; i < n; i++) {
        r <<= 1;
        if (r >> deg & 1)
            r ^= g;
    }
    return r;
}

/* Minimal polynomial of alpha^j over GF(2), by the product over its conjugates. */
static void min_poly(int j, int m, int order, uint64_t *out)
{
    unsigned coef[64] = {1};
    int deg = 0;
    long e = j % order;
    do {
        unsigned root = m == 11 ? gf11_exp[e] : gf14_exp[e];
        for (int i = deg + 1; i > 0; i--)
            coef[i] = coef[i - 1] ^ (m == 11 ? gf11_mul(coef[i], root) : gf14_mul(coef[i], root));
        coef[0] = m == 11 ? gf11_mul(coef[0], root) : gf14_mul(coef[0], root);
        deg++;
        e = (2 * e) % order;
    } while (e != j % order);
    *out = 0;
    for (int i = 0; i <= deg; i++) {
        CHECK(coef[i] <= 1, "minimal polynomial of alpha^%d not binary", j);
        *out |= (uint64_t)(coef[i] & 1) << i;
    }
}

static uint64_t poly_mul(uint64_t a, uint64_t b)
{
    uint64_t r = 0;
    for (int i = 0; i < 64; i++)
        if (b >> i & 1)
            r ^= a << i;
    return r;
}

static void check_generators(void)
{
    uint64_t m1, m3, m5, m7;

    min_poly(1, 11, GF11_ORDER, &m1);
    min_poly(3, 11, GF11_ORDER, &m3);
    min_poly(5, 11, GF11_ORDER, &m5);
    CHECK(m1 == 0x805 && m3 == 0x925 && m5 == 0x88d, "GF(2^11) minimal polynomials %llx %llx %llx",
          (unsigned long long)m1, (unsigned long long)m3, (unsigned long long)m5);
    CHECK(poly_mul(poly_mul(m1, m3), m5) == GEN_SC, "GEN_SC is not m1 m3 m5");
    CHECK(x_pow_mod(GF11_ORDER, GEN_SC, GEN_SC_DEG) == 1, "GEN_SC does not divide x^2047 - 1");

    min_poly(1, 14, GF14_ORDER, &m1);
    min_poly(3, 14, GF14_ORDER, &m3);
    min_poly(5, 14, GF14_ORDER, &m5);
    min_poly(7, 14, GF14_ORDER, &m7);
    uint64_t gen = poly_mul(poly_mul(m1, m3), poly_mul(m5, m7));
    CHECK(m1 == GF14_POLY, "GF(2^14) alpha is not a root of the field polynomial");
    CHECK(gen == GEN_OUTER, "GEN_OUTER is not m1 m3 m5 m7 (%llx)", (unsigned long long)gen);
    CHECK(x_pow_mod(GF14_ORDER, GEN_OUTER, GEN_OUTER_DEG) == 1,
          "GEN_OUTER does not divide x^16383 - 1");

    /* both fields primitive: alpha has full order */
    int seen11 = 0;
    for (int i = 1; i < GF11_ORDER; i++)
        seen11 |= gf11_exp[i] == 1;
    int seen14 = 0;
    for (int i = 1; i < GF14_ORDER; i++)
        seen14 |= gf14_exp[i] == 1;
    CHECK(!seen11 && !seen14, "field polynomial not primitive");
}

/* STAIRCASE COMPONENT CODE */

static void check_staircase(void)
{
    static unsigned char prev[BFEC_BLOCK_BITS];
    static unsigned char block[BFEC_BLOCK_BITS];
    unsigned char code[BFEC_SC_N];

    for (int i = 0; i < BFEC_BLOCK_BITS; i++) {
        prev[i] = bfec_rng_next(&rng) & 1;
        block[i] = bfec_rng_next(&rng) & 1;
    }
    bfec_sc_encode(prev, block);

    for (int r = 0; r < BFEC_ROWS; r++) {
        for (int p = 0; p < 512; p++)
            code[p] = prev[BFEC_COLS * p + r];
        memcpy(code + 512, block + BFEC_COLS * r, 512);
        CHECK(bfec_sc_syndrome(code) == 0, "row %d of an encoded block has a syndrome", r);

        /* correctable pattern of weight 0..3 */
        int weight = r % 4;
        int err[4];
        int found[3];
        rand_positions(err, weight, BFEC_SC_N);
        for (int i = 0; i < weight; i++)
            code[err[i]] ^= 1;
        long long syn = bfec_sc_syndrome(code);
        int count = bfec_sc_decode(syn, found);
        CHECK(count == weight, "staircase: %d errors decoded as %d", weight, count);
        for (int i = 0; i < weight && count == weight; i++)
            CHECK(found[i] == err[i], "staircase: error %d at %d decoded at %d", i, err[i], found[i]);
    }

    /* four errors: fail, or a weight-3 pattern at distance 7 */
    int fails = 0;
    for (int trial = 0; trial < 2000; trial++) {
        int err[4];
        int found[3];
        rand_positions(err, 4, BFEC_SC_N);
        uint64_t syn = 0;
        for (int i = 0; i < 4; i++)
            syn ^= bfec_sc_h(err[i]);
        int count = bfec_sc_decode((long long)syn, found);
        if (count < 0) {
            fails++;
            continue;
        }
        uint64_t back = 0;
        for (int i = 0; i < count; i++)
            back ^= bfec_sc_h(found[i]);
        CHECK(count == 3 && back == syn, "staircase: 4 errors miscorrected to %d errors", count);
    }
    CHECK(fails > 1000, "staircase: only %d of 2000 four-error patterns detected", fails);

    /* errors in the shortened-away positions must not be accepted */
    for (int trial = 0; trial < 2000; trial++) {
        int outside = 1024 + rand_below(GF11_ORDER - 1024);
        int inside[2];
        int found[3];
        int weight = trial % 3;
        rand_positions(inside, weight, BFEC_SC_N);
        uint64_t s1 = gf11_exp[outside];
        uint64_t s3 = gf11_exp[(3L * outside) % GF11_ORDER];
        uint64_t s5 = gf11_exp[(5L * outside) % GF11_ORDER];
        uint64_t syn = s1 | s3 << 11 | s5 << 22;
        for (int i = 0; i < weight; i++)
            syn ^= bfec_sc_h(inside[i]);
        CHECK(bfec_sc_decode((long long)syn, found) == -1,
              "staircase: error at exponent %d outside the code accepted", outside);
    }
}

/* OUTER CODE */

static void check_outer(void)
{
    static unsigned char bits[BFEC_OUTER_N];
    int syn[4];

    for (int trial = 0; trial < 40; trial++) {
        for (int i = 0; i < BFEC_OUTER_N; i++)
            bits[i] = bfec_rng_next(&rng) & 1;
        bfec_outer_parity(bits);
        bfec_outer_syndromes(bits, syn);
        CHECK(!syn[0] && !syn[1] && !syn[2] && !syn[3], "outer codeword has a syndrome");

        int weight = trial % 5;
        int err[5];
        int found[4];
        rand_positions(err, weight, BFEC_OUTER_N);
        for (int i = 0; i < weight; i++)
            bits[err[i]] ^= 1;
        bfec_outer_syndromes(bits, syn);
        int count = bfec_outer_decode(syn, found);
        CHECK(count == weight, "outer: %d errors decoded as %d", weight, count);
        for (int i = 0; i < weight && count == weight; i++)
            CHECK(found[i] == err[i], "outer: error at %d decoded at %d", err[i], found[i]);
    }

    /* five errors: fail, or a weight-4 pattern that reproduces the syndrome */
    int fails = 0;
    for (int trial = 0; trial < 200; trial++) {
        int err[5];
        int found[4];
        int s[4] = {0, 0, 0, 0};
        rand_positions(err, 5, BFEC_OUTER_N);
        for (int i = 0; i < 5; i++) {
            long e = BFEC_OUTER_N - 1 - err[i];
            for (int j = 0; j < 4; j++)
                s[j] ^= gf14_exp[((2 * j + 1) * e) % GF14_ORDER];
        }
        int count = bfec_outer_decode(s, found);
        if (count < 0) {
            fails++;
            continue;
        }
        CHECK(count == 4, "outer: 5 errors miscorrected to %d", count);
    }
    CHECK(fails > 150, "outer: only %d of 200 five-error patterns detected", fails);

    for (int trial = 0; trial < 200; trial++) {
        int found[4];
        long e = BFEC_OUTER_N + rand_below(GF14_ORDER - BFEC_OUTER_N);
        int s[4];
        for (int j = 0; j < 4; j++)
            s[j] = gf14_exp[((2 * j + 1) * e) % GF14_ORDER];
        CHECK(bfec_outer_decode(s, found) == -1, "outer: error at exponent %ld accepted", e);
    }
}

/* INNER CODE */

static void check_inner(void)
{
    int member[BFEC_INNER_N][2];
    int members[BFEC_INNER_N];

    /* structure: 17 distinct bits per check, each information bit in one even and one odd check */
    memset(members, 0, sizeof(members));
    for (int i = 0; i < BFEC_INNER_M; i++)
        for (int s = 0; s < 17; s++) {
            int v = bfec_ldpc_check_var(i, s);
            if (members[v] < 2)
                member[v][members[v]] = i;
            members[v]++;
        }
    for (int v = 0; v < BFEC_INNER_K; v++)
        CHECK(members[v] == 2 && (member[v][0] + member[v][1]) % 2 == 1,
              "information bit %d is not in one even and one odd check", v);
    for (int v = BFEC_INNER_K; v < BFEC_INNER_N; v++)
        CHECK(members[v] == 1, "parity bit %d in %d checks", v - BFEC_INNER_K, members[v]);

    /* girth at least 6: no two checks share two bits */
    int cycles4 = 0;
    for (int a = 0; a < BFEC_INNER_M; a++)
        for (int b = a + 1; b < BFEC_INNER_M; b++) {
            int shared = 0;
            for (int s = 0; s < 17; s++)
                for (int u = 0; u < 17; u++)
                    shared += bfec_ldpc_check_var(a, s) == bfec_ldpc_check_var(b, u);
            cycles4 += shared > 1;
        }
    CHECK(cycles4 == 0, "%d pairs of checks share two bits", cycles4);

    /* line order: information first 128, parity, information rest */
    CHECK(bfec_ldpc_var_line(0) == 0 && bfec_ldpc_var_line(127) == 127 &&
              bfec_ldpc_var_line(128) == 160 && bfec_ldpc_var_line(BFEC_INNER_K) == 128 &&
              bfec_ldpc_var_line(BFEC_INNER_N - 1) == 159,
          "line order");

    /* encoder and decoder round trips */
    for (int trial = 0; trial < 500; trial++) {
        unsigned char info[BFEC_INNER_K];
        unsigned char line[BFEC_INNER_N];
        signed char llr[BFEC_INNER_N];
        signed char post[BFEC_INNER_K];
        unsigned char ch_sign[BFEC_INNER_K];
        int unsat;

        for (int k = 0; k < BFEC_INNER_K; k++)
            info[k] = bfec_rng_next(&rng) & 1;
        bfec_ldpc_encode(info, line);
        for (int n = 0; n < BFEC_INNER_N; n++)
            llr[n] = line[n] ? -(signed char)(8 + rand_below(8)) : (signed char)(8 + rand_below(8));
        bfec_ldpc_decode(llr, post, ch_sign, &unsat);
        CHECK(unsat == 0, "encoded codeword leaves %d checks unsatisfied", unsat);
        int flips = 0;
        for (int k = 0; k < BFEC_INNER_K; k++)
            flips += (post[k] < 0) != info[k] || ch_sign[k] != info[k];
        CHECK(flips == 0, "noise-free codeword decoded with %d flips", flips);

        /* a few weak wrong-sign bits are corrected */
        int err[3];
        rand_positions(err, 1 + trial % 3, BFEC_INNER_N);
        for (int i = 0; i < 1 + trial % 3; i++)
            llr[err[i]] = line[err[i]] ? 2 : -2;
        bfec_ldpc_decode(llr, post, ch_sign, &unsat);
        CHECK(unsat > 0, "wrong-sign bits left every check satisfied");
        flips = 0;
        for (int k = 0; k < BFEC_INNER_K; k++)
            flips += (post[k] < 0) != info[k];
        CHECK(flips == 0, "%d weak errors left %d wrong bits", 1 + trial % 3, flips);
    }

    /* runs of 10 or more inverted LLRs inside one codeword */
    int worst = BFEC_INNER_M;
    signed char llr[BFEC_INNER_N];
    for (int start = 0; start < BFEC_INNER_N; start++)
        for (int end = start + 10; end <= BFEC_INNER_N; end++) {
            for (int n = 0; n < BFEC_INNER_N; n++)
                llr[n] = n >= start && n < end ? -1 : 1;
            int unsat = bfec_ldpc_unsat(llr);
            if (unsat < worst)
                worst = unsat;
            CHECK(unsat >= 8, "run %d..%d leaves %d checks unsatisfied", start, end - 1, unsat);
        }
    for (int n = 0; n < BFEC_INNER_N; n++)
        llr[n] = -1;
    CHECK(bfec_ldpc_unsat(llr) == BFEC_INNER_M, "inverted codeword");
    printf("inner: fewest unsatisfied checks after a run of 10 or more: %d\n", worst);
}

/* ALIGNMENT WORD */

static void check_align_word(void)
{
    int weight = 0;
    int peak = 0;
    for (int i = 0; i < 128; i++)
        weight += align_bit(i);
    for (int shift = 1; shift < 128; shift++) {
        int sum = 0;
        for (int i = 0; i + shift < 128; i++)
            sum += (1 - 2 * align_bit(i)) * (1 - 2 * align_bit(i + shift));
        if (abs(sum) > peak)
            peak = abs(sum);
    }
    CHECK(weight == 64, "alignment word weight %d", weight);
    CHECK(peak == 10, "alignment word peak sidelobe %d", peak);
    printf("alignment word: weight %d, peak sidelobe %d\n", weight, peak);
}

/* TRANSMITTER */

static void check_tx(void)
{
    static unsigned char payload[BFEC_PAYLOAD_BITS];
    static unsigned char block[2][BFEC_BLOCK_BITS];
    static unsigned char line[BFEC_LINE_BITS];
    static unsigned char prbs[BFEC_PAYLOAD_BITS];
    unsigned char bits[BFEC_OUTER_N];
    unsigned char code[BFEC_SC_N];

    bfec_tx_reset();
    for (int frame = 0; frame < 3; frame++) {
        int mfc = 0xfffe + frame;
        int start = frame == 0;
        unsigned char *cur = block[frame % 2];
        unsigned char *prev = block[(frame + 1) % 2];
        if (start)
            memset(prev, 0, BFEC_BLOCK_BITS);

        for (int n = 0; n < BFEC_PAYLOAD_BITS; n++)
            payload[n] = bfec_rng_next(&rng) & 1;
        bfec_tx_frame(mfc & 0xffff, 0x5a, start, payload, cur, line);

        /* header */
        int bad = 0;
        for (int i = 0; i < 128; i++)
            bad += cur[i] != align_bit(i);
        for (int i = 0; i < 16; i++)
            bad += cur[HDR_MFC_LSB + i] != ((mfc >> i) & 1);
        for (int i = 0; i < 8; i++)
            bad += cur[HDR_STATUS_LSB + i] != ((0x5a >> i) & 1);
        for (int i = 0; i < 16; i++)
            bad += cur[HDR_START_LSB + i] != (start ? (i & 1) : 0);
        for (int i = 168; i < HDR_BITS; i++)
            bad += cur[i];
        CHECK(bad == 0, "frame %d header has %d wrong bits", frame, bad);

        /* payload comes back after descrambling */
        bfec_prbs_fill(mfc & 0xffff, prbs);
        int n = 0;
        bad = 0;
        for (int r = 0; r < BFEC_ROWS; r++)
            for (int c = 0; c < BFEC_INFO_COLS; c++)
                if (bfec_is_payload(r, c)) {
                    bad += (cur[BFEC_COLS * r + c] ^ prbs[n]) != payload[n];
                    n++;
                }
        CHECK(n == BFEC_PAYLOAD_BITS && bad == 0, "frame %d payload: %d bits, %d wrong", frame, n, bad);

        /* all three codes */
        for (int m = 0; m < BFEC_OUTER_CW; m++) {
            int syn[4];
            bfec_outer_gather(cur, m, bits);
            bfec_outer_syndromes(bits, syn);
            CHECK(!syn[0] && !syn[1] && !syn[2] && !syn[3], "frame %d outer codeword %d", frame, m);
        }
        int rows_bad = 0;
        for (int r = 0; r < BFEC_ROWS; r++) {
            for (int p = 0; p < 512; p++)
                code[p] = prev[BFEC_COLS * p + r];
            memcpy(code + 512, cur + BFEC_COLS * r, 512);
            rows_bad += bfec_sc_syndrome(code) != 0;
        }
        CHECK(rows_bad == 0, "frame %d: %d row codes with a syndrome", frame, rows_bad);
        int cw_bad = 0;
        for (int c = 0; c < 1024; c++) {
            signed char llr[BFEC_INNER_N];
            for (int i = 0; i < BFEC_INNER_N; i++)
                llr[i] = line[BFEC_INNER_N * c + i] ? -1 : 1;
            cw_bad += bfec_ldpc_unsat(llr) != 0;
            for (int k = 0; k < BFEC_INNER_K; k++)
                cw_bad += line[BFEC_INNER_N * c + ldpc_info_line(k)] !=
                          cur[BFEC_COLS * (c / 2) + 256 * (c % 2) + k];
        }
        CHECK(cw_bad == 0, "frame %d: %d inner codeword faults", frame, cw_bad);
        bad = 0;
        for (int i = 0; i < 128; i++)
            bad += line[i] != align_bit(i);
        CHECK(bad == 0, "frame %d does not start with the alignment word", frame);
    }

    /* the scrambler seed is never zero and follows the counter */
    bfec_prbs_fill(0, prbs);
    int ones = 0;
    for (int i = 0; i < 31; i++)
        ones += prbs[i];
    CHECK(ones == 15 && prbs[0] == 0 && prbs[16] == 1, "scrambler seed of counter 0");
}

/* CHANNEL */

static void check_channel(void)
{
    static unsigned char line[BFEC_LINE_BITS];
    static signed char llr[BFEC_LINE_BITS];
    static signed char again[BFEC_LINE_BITS];
    const double bers[3] = {1e-3, 1e-2, 3e-2};

    for (int i = 0; i < BFEC_LINE_BITS; i++)
        line[i] = bfec_rng_next(&rng) & 1;
    for (int b = 0; b < 3; b++) {
        bfec_chan_awgn(line, bers[b], 11 + b, llr);
        long errors = 0;
        int out_of_range = 0;
        for (int i = 0; i < BFEC_LINE_BITS; i++) {
            errors += (llr[i] < 0) != line[i];
            out_of_range += llr[i] < -16 || llr[i] > 15;
        }
        double ber = (double)errors / BFEC_LINE_BITS;
        printf("channel: pre-FEC BER %.1e measured %.3e\n", bers[b], ber);
        double expected = bers[b] * BFEC_LINE_BITS;
        CHECK(fabs(errors - expected) < 4.0 * sqrt(expected), "channel BER %.3e for %.1e", ber,
              bers[b]);
        CHECK(out_of_range == 0, "LLR outside 5 bits");
    }
    bfec_chan_awgn(line, 1e-2, 7, llr);
    bfec_chan_awgn(line, 1e-2, 7, again);
    CHECK(memcmp(llr, again, BFEC_LINE_BITS) == 0, "channel not repeatable on one seed");
    bfec_chan_awgn(line, 1e-2, 8, again);
    CHECK(memcmp(llr, again, BFEC_LINE_BITS) != 0, "channel ignores its seed");
}

int main(void)
{
    bfec_rng_seed(&rng, 1);

    check_generators();
    check_align_word();
    check_staircase();
    check_outer();
    check_inner();
    check_tx();
    check_channel();

    printf("%ld checks, %ld failed\n", checks, failures);
    if (failures || checks == 0) {
        printf("TEST FAILED\n");
        return 1;
    }
    printf("TEST PASSED\n");
    return 0;
}

#include <math.h>

#include "bfec_internal.h"
#include "bfec_model.h"

static _Thread_local double chan_scale = BFEC_CHAN_SCALE;

/* PRNG: xoshiro256** seeded through splitmix64 */

void bfec_rng_seed(bfec_rng_t *rng, uint64_t seed)
{
    uint64_t x = seed;
    for (int i = 0; i < 4; i++) {
        x += 0x9e3779b97f4a7c15ULL;
        uint64_t z = x;
        z = (z ^ (z >> 30)) * 0xbf58476d1ce4e5b9ULL;
        z = (z ^ (z >> 27)) * 0x94d049bb133111ebULL;
        rng->s[i] = z ^ (z >> 31);
    }
    rng->spare_valid = 0;
}

static inline uint64_t rotl(uint64_t x, int k)
{
    return (x << k) | (x >> (64 - k));
}

uint64_t bfec_rng_next(bfec_rng_t *rng)
{
    uint64_t *s = rng->s;
    uint64_t result = rotl(s[1] * 5, 7) * 9;
    uint64_t t = s[1] << 17;
    s[2] ^= s[0];
    s[3] ^= s[1];
    s[1] ^= s[2];
    s[0] ^= s[3];
    s[2] ^= t;
    s[3] = rotl(s[3], 45);
    return result;
}

double bfec_rng_uniform(bfec_rng_t *rng)
{
    return (double)(bfec_rng_next(rng) >> 11) * (1.0 / 9007199254740992.0);
}

/* Marsaglia polar method, the second deviate kept for the next call. */
double bfec_rng_gauss(bfec_rng_t *rng)
{
    if (rng->spare_valid) {
        rng->spare_valid = 0;
        return rng->spare;
    }
    double u, v, s;
    do {
        u = 2.0 * bfec_rng_uniform(rng) - 1.0;
        v = 2.0 * bfec_rng_uniform(rng) - 1.0;
        s = u * u + v * v;
    } while (s >= 1.0 || s == 0.0);
    double f = sqrt(-2.0 * log(s) / s);
    rng->spare = v * f;
    rng->spare_valid = 1;
    return u * f;
}

/* CHANNEL */

static double q_func(double x)
{
    return 0.5 * erfc(x / sqrt(2.0));
}

/* Noise standard deviation for unit BPSK amplitude at which the hard decisions of the
   quantized LLRs have error rate pre_ber. A sample that rounds to zero reads as a 0, so
   the decision threshold sits half a step below zero. */
double bfec_chan_pre_ber(double sigma)
{
    double half_step = 0.5 / chan_scale;
    return 0.5 * (q_func((1.0 + half_step) / sigma) + q_func((1.0 - half_step) / sigma));
}

double bfec_chan_sigma(double pre_ber)
{
    double lo = 1e-3;
    double hi = 1e3;
    for (int i = 0; i < 200; i++) {
        double mid = sqrt(lo * hi);
        if (bfec_chan_pre_ber(mid) > pre_ber)
            hi = mid;
        else
            lo = mid;
    }
    return sqrt(lo * hi);
}

void bfec_chan_set_scale(double scale)
{
    chan_scale = scale > 0.0 ? scale : BFEC_CHAN_SCALE;
}

double bfec_chan_get_scale(void)
{
    return chan_scale;
}

signed char bfec_chan_quantize(double y)
{
    long q = lround(y * chan_scale);
    if (q > 15)
        q = 15;
    if (q < -15)
        q = -15;
    return (signed char)q;
}

void bfec_chan_awgn_soft(const unsigned char *line, int count, double pre_ber, bfec_rng_t *rng,
                         double *y)
{
    double sigma = bfec_chan_sigma(pre_ber);
    for (int i = 0; i < count; i++)
        y[i] = (line[i] ? -1.0 : 1.0) + sigma * bfec_rng_gauss(rng);
}

void bfec_chan_awgn(const unsigned char *line, double pre_ber, unsigned int seed, signed char *llr)
{
    bfec_rng_t rng;
    double sigma = bfec_chan_sigma(pre_ber);

    bfec_rng_seed(&rng, seed);
    for (int i = 0; i < BFEC_LINE_BITS; i++) {
        double y = (line[i] ? -1.0 : 1.0) + sigma * bfec_rng_gauss(&rng);
        llr[i] = bfec_chan_quantize(y);
    }
}

/* IMPAIRMENTS */

static signed char wrong_sign(unsigned char bit)
{
    return bit ? 15 : -16;
}

/* Apply impairments to LLRs base..base+count-1 of a stream; line holds the sent bits. */
void bfec_imp_apply(signed char *llr, const unsigned char *line, long long base, long long count,
                    const bfec_imp_t *imp, int imp_count)
{
    for (int k = 0; k < imp_count; k++) {
        long long first = imp[k].start > base ? imp[k].start : base;
        long long end = imp[k].start + imp[k].length;
        if (end > base + count)
            end = base + count;
        for (long long n = first; n < end; n++) {
            signed char *x = &llr[n - base];
            switch (imp[k].kind) {
            case BFEC_IMP_BURST:
                *x = wrong_sign(line[n - base]);
                break;
            case BFEC_IMP_ERASURE:
            case BFEC_IMP_LOS:
                *x = 0;
                break;
            case BFEC_IMP_SLIP:
                *x = *x == -16 ? 15 : (signed char)-*x;
                break;
            default:
                break;
            }
        }
    }
}

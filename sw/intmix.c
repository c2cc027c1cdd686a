#define WORDS 64

static unsigned long table[WORDS];
static double weights[WORDS];
static const double step = 0.375;

static unsigned long mix(unsigned long x)
{
    x ^= x >> 31;
    x *= 0x7fb5d329728ea185UL;
    x ^= x >> 27;
    x *= 0x81dadef4bc2dd44dUL;
    return x ^ (x >> 33);
}

int main(void)
{
    unsigned long hash = 1;
    long quotient_sum = 0;
    double weight = 1.0;
    double total = 0.0;
    int above = 0;
    int i, j;

    for (i = 0; i < WORDS; i++) {
        table[i] = mix(i + 1);
        weights[i] = weight;
        weight = weight * 0.75 + step;
    }

    for (i = 0; i < WORDS; i++) {
        long v = (long)(table[i] >> 3);
        long d = (long)(table[(i * 7) % WORDS] & 0xffff) - 0x8000;
        if (d != 0) {
            quotient_sum += v / d;
            quotient_sum ^= (long)((unsigned long)v % (unsigned long)(d < 0 ? -d : d));
        }
        hash = hash * 131 + (table[i] % 1000003);
    }

    for (i = 0; i < WORDS; i++)
        for (j = i + 1; j < WORDS; j++)
            if (weights[j] > weights[i]) {
                double t = weights[i];
                weights[i] = weights[j];
                weights[j] = t;
            }

    for (i = 0; i < WORDS; i++) {
        total = total + weights[i] * step - weights[WORDS - 1 - i];
        if (weights[i] >= 1.25)
            above++;
    }

    for (i = 1; i < WORDS; i++)
        if (weights[i - 1] < weights[i])
            return 1;
    return (hash == 0 && quotient_sum == 0 && total == 0.0 && above == 0) ? 4 : 0;
}

#define SIZE 6

static const double seeds[8] = {
    0.5, -1.25, 3.0625, 0.1, -7.75, 2.2, 1e-3, -0.3
};

static double a[SIZE][SIZE];
static double b[SIZE][SIZE];
static double c[SIZE][SIZE];
static double poly[SIZE];
static long histogram[4];

static double horner(const double *k, int n, double x)
{
    double r = 0.0;
    int i;
    for (i = n - 1; i >= 0; i--)
        r = r * x + k[i];
    return r;
}

static double absolute(double x)
{
    return x < 0.0 ? -x : x;
}

int main(void)
{
    double scale = 1.0;
    double largest = 0.0;
    unsigned long bits = 0;
    int i, j, k;

    for (i = 0; i < SIZE; i++) {
        for (j = 0; j < SIZE; j++) {
            a[i][j] = seeds[(i + j) & 7] * scale;
            b[i][j] = seeds[(i * 3 + j) & 7] - scale;
            scale = scale * 1.0625 + seeds[j & 7] * 0.001;
        }
        poly[i] = seeds[i & 7];
    }

    for (i = 0; i < SIZE; i++)
        for (j = 0; j < SIZE; j++) {
            double sum = 0.0;
            for (k = 0; k < SIZE; k++)
                sum = sum + a[i][k] * b[k][j];
            c[i][j] = sum;
        }

    for (i = 0; i < SIZE; i++)
        for (j = 0; j < SIZE; j++) {
            double v = horner(poly, SIZE, c[i][j] * 0.01);
            double m = absolute(v);
            if (m > largest)
                largest = m;
            if (v < -1.0)
                histogram[0]++;
            else if (v < 0.0)
                histogram[1]++;
            else if (v <= 1.0)
                histogram[2]++;
            else
                histogram[3]++;
            union { double d; unsigned long u; } pun;
            pun.d = v;
            bits = (bits << 5) ^ (bits >> 59) ^ pun.u;
        }

    if (histogram[0] + histogram[1] + histogram[2] + histogram[3] != SIZE * SIZE)
        return 1;
    return (bits & 1) == 0 && largest == 0.0 ? 3 : 0;
}

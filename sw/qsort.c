#define COUNT 200

static long values[COUNT];
static unsigned long seed = 0x2545F4914F6CDD1DUL;

static long next_random(void)
{
    seed = seed * 6364136223846793005UL + 1442695040888963407UL;
    return (long)(seed >> 17) - (1L << 45);
}

static void swap(long *a, long *b)
{
    long t = *a;
    *a = *b;
    *b = t;
}

static void quick_sort(long *a, int low, int high)
{
    while (low < high) {
        long pivot = a[(low + high) / 2];
        int i = low;
        int j = high;
        while (i <= j) {
            while (a[i] < pivot)
                i++;
            while (a[j] > pivot)
                j--;
            if (i <= j) {
                swap(&a[i], &a[j]);
                i++;
                j--;
            }
        }
        if (j - low < high - i) {
            quick_sort(a, low, j);
            low = i;
        } else {
            quick_sort(a, i, high);
            high = j;
        }
    }
}

int main(void)
{
    unsigned long sum = 0;
    int i;

    for (i = 0; i < COUNT; i++)
        values[i] = next_random();

    quick_sort(values, 0, COUNT - 1);

    for (i = 1; i < COUNT; i++) {
        if (values[i - 1] > values[i])
            return 1;
        sum = sum * 31 + (unsigned long)values[i];
    }
    return (sum % 251) == 0 ? 2 : 0;
}

// Coverage closure tests

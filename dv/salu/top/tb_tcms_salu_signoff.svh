// Sign-off tests: clear after reset, counter wrap

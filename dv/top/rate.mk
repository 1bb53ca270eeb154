# Rate accuracy tests

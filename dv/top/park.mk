# Group parking tests

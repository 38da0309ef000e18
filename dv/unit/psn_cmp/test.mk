# PSN function test settings
SEEDS := 1 2

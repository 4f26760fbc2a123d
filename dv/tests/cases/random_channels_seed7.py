from random_channels import main

main(seed=7)

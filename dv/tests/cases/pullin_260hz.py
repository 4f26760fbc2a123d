from pullin_250hz import main

main(260.0)

ram_models/fakeram7_256x32.v
ram_models/fakeram7_256x34.v
ram_models/fakeram_512x8.v
ram_models/fakeram_256x64.v
ram_models/fakeram7_128x64.v
ram_models/fakeram7_64x25.v

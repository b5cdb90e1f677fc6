ram_models/fakeram7_256x32.v
ram_models/fakeram_512x8.v
ram_models/fakeregfile_128x64.v

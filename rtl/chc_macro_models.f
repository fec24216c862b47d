macro_models/fakeregfile_32x46.v
macro_models/fakeregfile_64x64.v
macro_models/fakeregfile_128x64.v
